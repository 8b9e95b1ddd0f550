// Receive parser testbench

module tb_rx_parser;
  import gdr_pkg::*;

  localparam string CASES = "dv/tests/cases/rx_parser/frames.txt";
  localparam int EVENT_LATENCY = 6;
  localparam int STALL_LIMIT = 20000;
  localparam int CYCLE_LIMIT = 2000000;
  localparam int COUNTED_PACKET = 17;
  localparam int PACKET_OR_FULL = 18;
  localparam int COUNT_W = $clog2(CELLS + 1);
  localparam int MAX_ERRORS = 20;

  // Frame and expectation records
  class frame_c;
    int id;
    int beats;
    bit tuser;
    int gap;
    int reason;
    int kind;
    logic [KEEP_W-1:0] keep[$];
    logic [DATA_W-1:0] data[$];
    gdr_rx_event_t expected;
    int cells;
    bit timed;
    bit resolved_full;
    logic [CELL_W-1:0] head_cell;
    longint second_cycle;
    longint last_cycle;
  endclass

  class command_c;
    string name;
    int args[3];
    frame_c frame;
  endclass

  class job_c;
    frame_c frame;
    logic [CELL_W-1:0] head_cell;
  endclass

  logic clk;
  logic rst_n;
  longint cycle;
  int passed;
  int failed;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic rx_axis_tvalid;
  logic rx_axis_tready;
  logic [DATA_W-1:0] rx_axis_tdata;
  logic [KEEP_W-1:0] rx_axis_tkeep;
  logic rx_axis_tlast;
  logic rx_axis_tuser;
  logic [47:0] local_mac;
  logic [31:0] local_ipv4;
  logic [127:0] local_ipv6;
  logic [15:0] udp_port;
  logic enable;
  logic init_done;
  logic [COUNT_W-1:0] free_count;
  logic alloc_valid;
  logic [CELL_W-1:0] alloc_cell;
  logic alloc_ready;
  logic wr_valid;
  logic [CELL_W-1:0] wr_cell;
  logic [DATA_W-1:0] wr_data;
  logic link_valid;
  logic [CELL_W-1:0] link_cell;
  logic [CELL_W-1:0] link_next;
  logic rd_valid;
  logic [CELL_W-1:0] rd_cell;
  logic rd_data_valid;
  logic [DATA_W-1:0] rd_data;
  logic [CELL_W-1:0] rd_next;
  logic free_valid;
  logic [CELL_W-1:0] free_cell;
  logic event_valid;
  logic event_ready;
  gdr_rx_event_t rx_event;
  gdr_rx_progress_t progress;
  logic [N_DROP_REASONS-1:0] drop;
  logic packet;
  logic [FRAME_BYTES_W-1:0] frame_bytes;

  gdr_pkt_buffer u_rxbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .free_count   (free_count),
      .alloc_valid  (alloc_valid),
      .alloc_cell   (alloc_cell),
      .alloc_ready  (alloc_ready),
      .wr_valid     (wr_valid),
      .wr_cell      (wr_cell),
      .wr_data      (wr_data),
      .link_valid   (link_valid),
      .link_cell    (link_cell),
      .link_next    (link_next),
      .rd_valid     (rd_valid),
      .rd_cell      (rd_cell),
      .rd_data_valid(rd_data_valid),
      .rd_data      (rd_data),
      .rd_next      (rd_next),
      .free_valid   (free_valid),
      .free_cell    (free_cell)
  );

  gdr_rx_parser u_parser (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .rx_axis_tvalid            (rx_axis_tvalid),
      .rx_axis_tready            (rx_axis_tready),
      .rx_axis_tdata             (rx_axis_tdata),
      .rx_axis_tkeep             (rx_axis_tkeep),
      .rx_axis_tlast             (rx_axis_tlast),
      .rx_axis_tuser             (rx_axis_tuser),
      .regs_parser_local_mac     (local_mac),
      .regs_parser_local_ipv4    (local_ipv4),
      .regs_parser_local_ipv6    (local_ipv6),
      .regs_parser_udp_port      (udp_port),
      .regs_parser_enable        (enable),
      .rxbuf_parser_init_done    (init_done),
      .rxbuf_parser_free_count   (free_count),
      .rxbuf_parser_alloc_valid  (alloc_valid),
      .rxbuf_parser_alloc_cell   (alloc_cell),
      .parser_rxbuf_alloc_ready  (alloc_ready),
      .parser_rxbuf_wr_valid     (wr_valid),
      .parser_rxbuf_wr_cell      (wr_cell),
      .parser_rxbuf_wr_data      (wr_data),
      .parser_rxbuf_link_valid   (link_valid),
      .parser_rxbuf_link_cell    (link_cell),
      .parser_rxbuf_link_next    (link_next),
      .parser_mpt_event_valid    (event_valid),
      .parser_mpt_event_ready    (event_ready),
      .parser_mpt_event          (rx_event),
      .parser_place_progress     (progress),
      .parser_regs_drop          (drop),
      .parser_regs_packet        (packet),
      .parser_regs_rx_frame_bytes(frame_bytes)
  );

  // Checks
  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_rx_parser: FAIL at cycle %0d: %s", cycle, what);
      if (failed >= MAX_ERRORS) $fatal(1, "tb_rx_parser: too many failures");
    end
  endtask

  function automatic string describe(gdr_rx_event_t event_fields);
    return $sformatf(
        {
          "%s cell %0d offset %0d length %0d opcode %02x ack %0d solicited %0d ",
          "ce %0d qpn %0d psn %0d oldest %0d crc %0d mac %0d ext %064x"
        },
        event_fields.kind.name(),
        event_fields.head_cell,
        event_fields.pay_offset,
        event_fields.pay_len,
        event_fields.opcode,
        event_fields.ack_req,
        event_fields.solicited,
        event_fields.ecn_ce,
        event_fields.qpn,
        event_fields.psn,
        event_fields.oldest_psn,
        event_fields.crc_ok,
        event_fields.mac_ok,
        event_fields.ext
    );
  endfunction

  // Read the case file
  command_c commands[$];

  function automatic string reason_name(int code);
    gdr_drop_reason_e reason;
    if (code == COUNTED_PACKET) return "packet";
    if (code == PACKET_OR_FULL) return "packet or BUF_FULL";
    reason = gdr_drop_reason_e'(code[4:0]);
    return reason.name();
  endfunction

  task automatic read_cases();
    int fd;
    int code;
    string word;
    string header;
    command_c command;
    frame_c frame;
    logic [KEEP_W-1:0] keep;
    logic [DATA_W-1:0] data;
    int fields[12];
    logic [EXT_W-1:0] ext;

    fd = $fopen(CASES, "r");
    if (fd == 0) $fatal(1, "tb_rx_parser: cannot open %s", CASES);
    code = $fgets(header, fd);
    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) break;
      command = new;
      command.name = word;
      case (word)
        "config": code = $fscanf(fd, "%h %h %h %h", local_mac, local_ipv4, local_ipv6, udp_port);
        "mode":   code = $fscanf(fd, "%d %d %d", command.args[0], command.args[1], command.args[2]);
        "rate":   code = $fscanf(fd, "%s", word);
        "reset":  code = $fscanf(fd, "%d %d", command.args[0], command.args[1]);
        "pause":  code = $fscanf(fd, "%d %d", command.args[0], command.args[1]);
        "frame": begin
          frame = new;
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d",
              frame.id,
              frame.beats,
              frame.tuser,
              frame.gap,
              frame.reason,
              frame.kind
          );
          for (int beat = 0; beat < frame.beats; beat++) begin
            code = $fscanf(fd, "%h %h", keep, data);
            frame.keep.push_back(keep);
            frame.data.push_back(data);
          end
          if (frame.kind != 0) begin
            code = $fscanf(
                fd,
                "%s %h %h %h %h %d %d %d %d %d %d %d %d %h",
                word,
                fields[0],
                fields[1],
                fields[2],
                fields[3],
                fields[4],
                fields[5],
                fields[6],
                fields[7],
                fields[8],
                fields[9],
                fields[10],
                fields[11],
                ext
            );
            frame.expected = '0;
            frame.expected.opcode = fields[0][7:0];
            frame.expected.qpn = fields[1][QPN_W-1:0];
            frame.expected.psn = fields[2][PSN_W-1:0];
            frame.expected.oldest_psn = fields[3][PSN_W-1:0];
            frame.expected.ack_req = fields[4][0];
            frame.expected.solicited = fields[5][0];
            frame.expected.ecn_ce = fields[6][0];
            frame.expected.pay_offset = fields[7][5:0];
            frame.expected.pay_len = fields[8][PLEN_W-1:0];
            frame.expected.crc_ok = fields[9][0];
            frame.expected.mac_ok = fields[10][0];
            frame.cells = fields[11];
            frame.expected.ext = gdr_ext_u'(ext);
          end
          command.frame = frame;
        end
        default:  ;
      endcase
      commands.push_back(command);
    end
    $fclose(fd);
    $display("tb_rx_parser: %0d commands read from %s", commands.size(), CASES);
  endtask

  // Bench state shared by the driver and the monitors
  int ready_percent;
  int gap_percent;
  bit hold_cells;
  frame_c reason_queue[$];
  frame_c event_queue[$];
  int event_part;
  job_c jobs[$];
  logic [CELL_W-1:0] held[$];
  int full_drops;
  longint last_progress;
  bit measuring;
  bit cutting;
  int stall_cycles;
  int burst_beats;
  longint burst_start;
  int counted[N_DROP_REASONS+1];
  int beats_taken;

  // Placement role state
  bit reader_busy;
  bit reader_pending;
  job_c reader_job;
  int reader_index;
  logic [CELL_W-1:0] reader_cell;

  function automatic bit idle();
    return reason_queue.size() == 0 && event_queue.size() == 0 && jobs.size() == 0 && !reader_busy;
  endfunction

  // Receive stream driver
  task automatic send_frame(frame_c frame, bit cut);
    repeat (frame.gap) @(negedge clk);
    if (!cut) begin
      reason_queue.push_back(frame);
      if (frame.kind != 0) event_queue.push_back(frame);
      frame.timed = ready_percent == 100;
    end
    for (int beat = 0; beat < frame.beats; beat++) begin
      while (gap_percent != 0 && $urandom_range(
          99
      ) < gap_percent) begin
        rx_axis_tvalid = 1'b0;
        @(negedge clk);
      end
      rx_axis_tvalid = 1'b1;
      rx_axis_tdata  = frame.data[beat];
      rx_axis_tkeep  = frame.keep[beat];
      rx_axis_tlast  = !cut && beat == frame.beats - 1;
      rx_axis_tuser  = rx_axis_tlast ? frame.tuser : 1'($urandom_range(1));
      while (!rx_axis_tready) begin
        if (measuring) stall_cycles++;
        @(negedge clk);
      end
      if (beat == 1) frame.second_cycle = cycle;
      if (rx_axis_tlast) frame.last_cycle = cycle;
      if (measuring) burst_beats++;
      @(negedge clk);
    end
    rx_axis_tvalid = 1'b0;
  endtask

  // Clear ENABLE after some beats of a frame: the frame is still taken whole, and the input
  // stays stopped until ENABLE is set again
  task automatic pause_frame(frame_c frame, int beats, int hold);
    int start;
    start = beats_taken;
    fork
      send_frame(frame, 1'b0);
      begin
        while (beats_taken - start < beats) @(negedge clk);
        enable = 1'b0;
      end
    join
    $display("tb_rx_parser: cycle %0d, ENABLE cleared after beat %0d, frame %0d of %0d beats taken",
             cycle, beats, frame.id, frame.beats);
    repeat (hold) begin
      @(negedge clk);
      check(!rx_axis_tready, "rx_axis_tready high while ENABLE is 0 between frames");
    end
    enable = 1'b1;
    @(negedge clk);
  endtask

  task automatic wait_idle();
    while (!idle()) @(negedge clk);
  endtask

  task automatic pulse_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    reason_queue.delete();
    event_queue.delete();
    event_part = 0;
    jobs.delete();
    held.delete();
    reader_busy = 1'b0;
    reader_pending = 1'b0;
    rst_n = 1'b1;
  endtask

  task automatic run_commands();
    command_c command;
    for (int index = 0; index < commands.size(); index++) begin
      command = commands[index];
      case (command.name)
        "mode": begin
          wait_idle();
          ready_percent = command.args[0];
          gap_percent = command.args[1];
          hold_cells = command.args[2] != 0;
          if (hold_cells) full_drops = 0;
          $display("tb_rx_parser: cycle %0d, event ready %0d%%, input gaps %0d%%, hold cells %0d",
                   cycle, ready_percent, gap_percent, hold_cells);
        end
        "rate": begin
          if (!measuring) begin
            wait_idle();
            measuring = 1'b1;
            stall_cycles = 0;
            burst_beats = 0;
            burst_start = cycle;
          end else begin
            measuring = 1'b0;
            check(stall_cycles == 0 && cycle - burst_start == longint'(burst_beats), $sformatf(
                  "back-to-back burst: %0d beats in %0d cycles, %0d stalls",
                  burst_beats,
                  cycle - burst_start,
                  stall_cycles
                  ));
            $display("tb_rx_parser: cycle %0d, burst of %0d beats in %0d cycles", cycle,
                     burst_beats, cycle - burst_start);
          end
        end
        "drain": wait_idle();
        "expect_full": begin
          wait_idle();
          check(full_drops > 0, "no frame dropped for a full buffer while cells were held");
          $display("tb_rx_parser: cycle %0d, %0d frames dropped with %0d cells held", cycle,
                   full_drops, held.size());
        end
        "release": begin
          wait_idle();
          hold_cells = 1'b0;
          while (held.size() != 0) @(negedge clk);
        end
        "reset": begin
          wait_idle();
          index++;
          cutting = 1'b1;
          send_frame(commands[index].frame, 1'b1);
          repeat (command.args[1]) @(negedge clk);
          $display("tb_rx_parser: cycle %0d, reset after %0d beats of frame %0d", cycle,
                   command.args[0], commands[index].frame.id);
          pulse_reset();
          cutting = 1'b0;
        end
        "pause": begin
          wait_idle();
          index++;
          pause_frame(commands[index].frame, command.args[0], command.args[1]);
        end
        "frame": send_frame(command.frame, 1'b0);
        "done":  wait_idle();
        default: ;
      endcase
    end
  endtask

  // Counters: one pulse per frame, in frame order
  task automatic watch_counters();
    if (rst_n && (drop != '0 || packet)) begin
      frame_c frame;
      int code;
      code = packet ? COUNTED_PACKET : $clog2(int'(drop));
      counted[code]++;
      last_progress = cycle;
      if (reason_queue.size() == 0) begin
        check(1'b0, $sformatf("counter pulse %s with no frame outstanding", reason_name(code)));
      end else begin
        frame = reason_queue.pop_front();

        // Check the byte count of a counted frame against the bytes sent
        if (packet) begin
          int sent;
          sent = 0;
          foreach (frame.keep[i]) sent += $countones(frame.keep[i]);
          check(int'(frame_bytes) == sent, $sformatf(
                "frame %0d counted %0d bytes, sent %0d", frame.id, frame_bytes, sent));
        end
        if (frame.reason == PACKET_OR_FULL) begin
          check(code == COUNTED_PACKET || code == int'(DROP_BUF_FULL), $sformatf(
                "frame %0d counted as %s", frame.id, reason_name(code)));
          if (code == int'(DROP_BUF_FULL)) begin
            frame.resolved_full = 1'b1;
            full_drops++;
          end
        end else begin
          check(code == frame.reason, $sformatf(
                "frame %0d counted as %s, expected %s",
                frame.id,
                reason_name(
                    code
                ),
                reason_name(
                    frame.reason
                )
                ));
        end
      end
    end
  endtask

  // Events: kind, fields, order and latency
  task automatic watch_events();
    if (!rst_n) begin
      event_ready = 1'b0;
    end else begin
      // Decide ready for the coming edge, then take the transfer it makes
      event_ready = ready_percent >= 100 || $urandom_range(99) < ready_percent;
      // A frame dropped for a full buffer sends no events
      while (event_queue.size() != 0 && event_queue[0].resolved_full && event_part == 0) begin
        void'(event_queue.pop_front());
      end
      if (event_valid && event_ready) begin
        frame_c frame;
        gdr_rx_event_t expected;
        job_c job;
        gdr_rx_kind_e kind;
        longint reference;
        if (event_queue.size() == 0 && cutting) begin
          // The frame to be cut by reset may already have sent its HEAD
        end else if (event_queue.size() == 0) begin
          check(1'b0, $sformatf(
                "unexpected %s event for QPN %0d", rx_event.kind.name(), rx_event.qpn));
        end else begin
          frame = event_queue[0];
          kind = frame.kind == 1 ? RXE_FULL : (event_part == 0 ? RXE_HEAD : RXE_TAIL);
          expected = frame.expected;
          expected.kind = kind;
          expected.head_cell = rx_event.head_cell;
          if (kind == RXE_HEAD) begin
            expected.crc_ok = 1'b0;
            expected.mac_ok = 1'b0;
          end
          check(rx_event == expected, $sformatf(
                "frame %0d event\n  got      %s\n  expected %s",
                frame.id,
                describe(
                    rx_event
                ),
                describe(
                    expected
                )
                ));
          if (frame.timed) begin
            reference = kind == RXE_HEAD ? frame.second_cycle : frame.last_cycle;
            check(cycle - reference == longint'(EVENT_LATENCY), $sformatf(
                  "frame %0d %s event after %0d cycles, expected %0d",
                  frame.id,
                  kind.name(),
                  cycle - reference,
                  EVENT_LATENCY
                  ));
          end
          if (kind != RXE_TAIL) begin
            frame.head_cell = rx_event.head_cell;
            job = new;
            job.frame = frame;
            job.head_cell = rx_event.head_cell;
            jobs.push_back(job);
          end else begin
            check(rx_event.head_cell == frame.head_cell, $sformatf(
                  "frame %0d TAIL names cell %0d", frame.id, rx_event.head_cell));
          end
          if (kind == RXE_HEAD) begin
            event_part = 1;
          end else begin
            event_part = 0;
            void'(event_queue.pop_front());
          end
        end
      end
    end
  endtask

  // Placement role: walk each packet's chain as it is written, check the
  // payload and free the cells
  function automatic bit cell_written(logic [CELL_W-1:0] head_cell, int index);
    return progress.head_cell != head_cell || progress.done || int'(progress.beats) > index;
  endfunction

  task automatic play_placement();
    rd_valid   = 1'b0;
    free_valid = 1'b0;
    if (rst_n) begin
      // Check the cell read in the last cycle, then release it
      if (reader_pending) begin
        frame_c frame;
        int start;
        int byte_index;
        int beat;
        bit check_data;
        frame = reader_job.frame;
        check(rd_data_valid, "read data missing");
        check_data = frame.expected.crc_ok && frame.expected.pay_len != 0;
        if (check_data) begin
          start = BEAT_BYTES + int'(frame.expected.pay_offset);
          for (int lane = 0; lane < BEAT_BYTES; lane++) begin
            int offset;
            offset = (reader_index - 1) * BEAT_BYTES + lane - int'(frame.expected.pay_offset);
            if (offset >= 0 && offset < int'(frame.expected.pay_len)) begin
              byte_index = start + offset;
              beat = byte_index / BEAT_BYTES;
              if (rd_data[lane*8+:8] != frame.data[beat][(byte_index%BEAT_BYTES)*8+:8]) begin
                check(1'b0, $sformatf(
                      "frame %0d payload byte %0d is %02x, expected %02x",
                      frame.id,
                      offset,
                      rd_data[lane*8+:8],
                      frame.data[beat][(byte_index%BEAT_BYTES)*8+:8]
                      ));
              end
            end
          end
          passed++;
        end
        if (hold_cells) held.push_back(reader_cell);
        else begin
          free_valid = 1'b1;
          free_cell  = reader_cell;
        end
        reader_pending = 1'b0;
        if (reader_index == frame.cells) reader_busy = 1'b0;
        else reader_cell = rd_next;
      end else if (held.size() != 0 && !hold_cells) begin
        free_valid = 1'b1;
        free_cell  = held.pop_front();
      end

      // Start the next packet
      if (!reader_busy && jobs.size() != 0) begin
        reader_job   = jobs.pop_front();
        reader_index = 0;
        reader_cell  = reader_job.head_cell;
        reader_busy  = 1'b1;
      end

      // Read the next cell once the parser has written it
      if (reader_busy && cell_written(reader_job.head_cell, reader_index)) begin
        rd_valid = 1'b1;
        rd_cell  = reader_cell;
        reader_index++;
        reader_pending = 1'b1;
      end
    end
  endtask

  // Counters before events, so a dropped frame is known before its turn
  always @(negedge clk) begin
    watch_counters();
    watch_events();
    play_placement();
  end

  always @(posedge clk) begin
    if (rx_axis_tvalid && rx_axis_tready) beats_taken <= beats_taken + 1;
  end

  // Hang detection
  always @(negedge clk) begin
    if (rx_axis_tvalid && rx_axis_tready) last_progress = cycle;
    if (cycle - last_progress > longint'(STALL_LIMIT)) begin
      $fatal(1, "tb_rx_parser: no progress for %0d cycles (reasons %0d, events %0d, jobs %0d)",
             STALL_LIMIT, reason_queue.size(), event_queue.size(), jobs.size());
    end
    if (cycle > longint'(CYCLE_LIMIT)) $fatal(1, "tb_rx_parser: cycle limit reached");
  end

  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    ready_percent = 100;
    gap_percent = 0;
    hold_cells = 1'b0;
    enable = 1'b1;
    beats_taken = 0;
    measuring = 1'b0;
    cutting = 1'b0;
    event_part = 0;
    reader_busy = 1'b0;
    reader_pending = 1'b0;
    last_progress = 0;
    rx_axis_tvalid = 1'b0;
    rx_axis_tdata = '0;
    rx_axis_tkeep = '0;
    rx_axis_tlast = 1'b0;
    rx_axis_tuser = 1'b0;
    rd_valid = 1'b0;
    rd_cell = '0;
    free_valid = 1'b0;
    free_cell = '0;
    event_ready = 1'b0;
    rst_n = 1'b0;
    read_cases();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_commands();
    repeat (20) @(negedge clk);
    // The parser may keep two cells allocated ahead
    check(free_count >= COUNT_W'(CELLS - 2), $sformatf("%0d cells free at the end", free_count));
    for (int code = 0; code <= N_DROP_REASONS; code++) begin
      if (counted[code] != 0) $display("tb_rx_parser: %-18s %0d", reason_name(code), counted[code]);
    end
    $display("tb_rx_parser: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rx_parser: failures");
    $finish;
  end

endmodule
