#!/usr/bin/env bash
# Check every captured frame
set -euo pipefail
python3 "$(dirname "$0")/../common/check_frames.py" "$1/frames.txt"
