// CRC-32 testbench

module tb_crc32_512;

  localparam int BEAT_BYTES = 64;
  localparam int BEAT_BITS = BEAT_BYTES * 8;
  localparam int LATENCY = 4;
  localparam int MAX_LENGTH = 4200;
  localparam int SHORT_LENGTH = 200;
  localparam int LONG_MESSAGES = 300;
  localparam int SHORT_MESSAGES = 1500;
  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int SEED = 32'h0c3c_0512;

  import "DPI-C" function int unsigned tb_zlib_crc32_byte(
    input int unsigned  crc,
    input byte unsigned value
  );

  typedef struct {
    logic [31:0] crc;
    longint      due;
    int          id;
  } expect_t;

  logic                     clk;
  logic                     rst_n;
  logic                     in_valid;
  logic                     in_sop;
  logic                     in_eop;
  logic    [ BEAT_BITS-1:0] in_data;
  logic    [BEAT_BYTES-1:0] in_keep;
  logic    [           5:0] in_first_byte;
  logic                     out_valid;
  logic    [          31:0] out_crc;

  longint                   cycle;
  int                       passed;
  int                       failed;
  expect_t                  expected      [$];

  gdr_crc32_512 u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_sop       (in_sop),
      .in_eop       (in_eop),
      .in_data      (in_data),
      .in_keep      (in_keep),
      .in_first_byte(in_first_byte),
      .out_valid    (out_valid),
      .out_crc      (out_crc)
  );

  tb_clock #(
      .NAME           ("tb_crc32_512"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // Compare each result with zlib and its cycle with the stated latency
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid) begin
        if (expected.size() == 0) begin
          failed++;
          $display("tb_crc32_512: FAIL unexpected result %08x at cycle %0d", out_crc, cycle);
        end else begin
          expect_t head;
          head = expected.pop_front();
          if (out_crc === head.crc && cycle == head.due) begin
            passed++;
          end else begin
            failed++;
            $display("tb_crc32_512: FAIL message %0d crc %08x cycle %0d, expected %08x cycle %0d",
                     head.id, out_crc, cycle, head.crc, head.due);
          end
        end
      end else if (expected.size() != 0 && expected[0].due <= cycle) begin
        failed++;
        $display("tb_crc32_512: FAIL message %0d result missing at cycle %0d", expected[0].id,
                 cycle);
        void'(expected.pop_front());
      end
    end
  end

  task automatic idle_beat();
    in_valid      <= 1'b0;
    in_sop        <= 1'($urandom);
    in_eop        <= 1'($urandom);
    in_keep       <= {$urandom, $urandom};
    in_first_byte <= 6'($urandom);
    for (int i = 0; i < BEAT_BITS / 32; i++) in_data[i*32+:32] <= $urandom;
    @(negedge clk);
  endtask

  // Send one message starting at byte offset first, with random filler
  // around it and optional idle cycles between beats
  task automatic send_message(int id, int length, int first, int gap_percent);
    byte unsigned message[];
    int unsigned crc;
    int beats;
    int last;
    logic [BEAT_BITS-1:0] data;

    message = new[length];
    crc = 0;
    for (int i = 0; i < length; i++) begin
      message[i] = 8'($urandom);
      crc = tb_zlib_crc32_byte(crc, message[i]);
    end
    beats = (first + length + BEAT_BYTES - 1) / BEAT_BYTES;
    last  = (first + length - 1) % BEAT_BYTES;

    for (int beat = 0; beat < beats; beat++) begin
      while ($urandom_range(99) < gap_percent) idle_beat();
      for (int i = 0; i < BEAT_BITS / 32; i++) data[i*32+:32] = $urandom;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        int position = beat * BEAT_BYTES + i - first;
        if (position >= 0 && position < length) data[i*8+:8] = message[position];
      end
      in_valid      <= 1'b1;
      in_sop        <= (beat == 0);
      in_eop        <= (beat == beats - 1);
      in_data       <= data;
      in_keep       <= (beat == beats - 1) ? BEAT_BYTES'((65'(1) << (last + 1)) - 1) : '1;
      in_first_byte <= (beat == 0) ? 6'(first) : 6'($urandom);
      if (beat == beats - 1)
        expected.push_back('{crc: crc, due: cycle + longint'(LATENCY), id: id});
      @(negedge clk);
    end
  endtask

  task automatic send_batch(string name, int count, int max_length, int gap_percent);
    int first_id;
    first_id = passed + failed + expected.size();
    $display("tb_crc32_512: %s, %0d messages", name, count);
    for (int i = 0; i < count; i++) begin
      send_message(first_id + i, $urandom_range(max_length, 1), $urandom_range(BEAT_BYTES - 1),
                   gap_percent);
    end
  endtask

  initial begin
    void'($urandom(SEED));
    cycle    = 0;
    passed   = 0;
    failed   = 0;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Fixed one-beat cases: each length at offset 0 and at the end of a beat
    $display("tb_crc32_512: short messages at both ends of a beat");
    for (int length = 1; length <= BEAT_BYTES; length++) begin
      send_message(length, length, 0, 0);
      send_message(length, length, BEAT_BYTES - length, 0);
    end

    send_batch("short messages back to back", SHORT_MESSAGES, SHORT_LENGTH, 0);
    send_batch("short messages with gaps", SHORT_MESSAGES, SHORT_LENGTH, 30);
    send_batch("long messages back to back", LONG_MESSAGES, MAX_LENGTH, 0);
    send_batch("long messages with gaps", LONG_MESSAGES, MAX_LENGTH, 20);

    idle_beat();
    repeat (LATENCY + 2) idle_beat();
    if (expected.size() != 0) begin
      failed += expected.size();
      $display("tb_crc32_512: FAIL %0d results never came", expected.size());
    end
    $display("tb_crc32_512: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_crc32_512: failed");
    $finish;
  end

endmodule
