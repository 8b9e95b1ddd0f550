# The header builder splits into about 20,000 partitions, which take over an
# hour one by one, so it is proved as one partition with plain SAT instead.
[partition *]
merge *

[strategy sat]
use sat
depth 3
