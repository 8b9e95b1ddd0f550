// Link between one engine's transmit stream and the other's receive stream

module tb_link_port #(
    parameter int DIR = 0
) (
    input  logic   clk,
    input  logic   tx_rst_n,
    input  logic   rx_rst_n,
    input  longint cycle,
    input  int     rx_engine,
    input  longint rx_engine_idle,
    output longint tx_idle,

    input  logic         tx_tvalid,
    output logic         tx_tready,
    input  logic [511:0] tx_tdata,
    input  logic [ 63:0] tx_tkeep,
    input  logic         tx_tlast,
    input  logic         tx_tuser,

    output logic         rx_tvalid,
    input  logic         rx_tready,
    output logic [511:0] rx_tdata,
    output logic [ 63:0] rx_tkeep,
    output logic         rx_tlast,
    output logic         rx_tuser
);
  import tb_top_pkg::*;

  import "DPI-C" function void tb_link_rx_cycle(
    input int d,
    input longint cycle,
    input int valid,
    input int ready
  );

  // Cycle of the last receive beat with tlast accepted by the other engine
  longint rx_last_cycle;
  longint tx_first_cycle;

  logic in_frame;
  logic held;
  logic [511:0] held_data;
  logic [63:0] held_keep;
  logic held_last;

  initial begin
    tx_idle = 0;
    rx_last_cycle = 0;
    tx_first_cycle = 0;
    in_frame = 1'b0;
    held = 1'b0;
    tx_tready = 1'b0;
    rx_tvalid = 1'b0;
    rx_tdata = '0;
    rx_tkeep = '0;
    rx_tlast = 1'b0;
    rx_tuser = 1'b0;
  end

  function automatic int keep_bytes(input logic [63:0] keep);
    int count = 0;
    for (int i = 0; i < 64; i++) count += int'(keep[i]);
    return count;
  endfunction

  // Transmit side: capture, stream rules and the MAC's ready pattern
  always @(posedge clk) begin
    if (!tx_tvalid) tx_idle <= tx_idle + 1;
    if (!tx_rst_n) begin
      in_frame <= 1'b0;
      held <= 1'b0;
      tx_tready <= 1'b0;
      // Skip the first edge, since a reset that starts low from a random initial value acts only on it
      if (tx_tvalid && cycle != 0) fail($sformatf("engine %0d tx_axis_tvalid high in reset", DIR));
    end else begin
      if (in_frame && !tx_tvalid) fail($sformatf("engine %0d idle cycle inside a frame", DIR));
      if (held && !(tx_tvalid && tx_tdata == held_data && tx_tkeep == held_keep &&
                    tx_tlast == held_last)) begin
        fail($sformatf("engine %0d changed a transmit beat before it was taken", DIR));
      end
      if (tx_tvalid && !in_frame && !held) tx_first_cycle <= cycle;
      held <= tx_tvalid && !tx_tready;
      held_data <= tx_tdata;
      held_keep <= tx_tkeep;
      held_last <= tx_tlast;
      if (tx_tvalid && tx_tready) begin
        if (!tx_tlast && tx_tkeep != '1)
          fail($sformatf("engine %0d partial beat inside a frame", DIR));
        if (tx_tlast && (tx_tkeep[0] != 1'b1 || ((tx_tkeep + 64'd1) & tx_tkeep) != '0)) begin
          fail($sformatf("engine %0d last beat keep 0x%0h not contiguous", DIR, tx_tkeep));
        end
        if (tx_tuser) fail($sformatf("engine %0d tx_axis_tuser high", DIR));
        tb_link_tx_beat(DIR, cycle, tx_tdata, tx_tkeep, int'(tx_tlast), tx_idle);
        tb_link_tx_taken(DIR, keep_bytes(tx_tkeep));
        in_frame <= !tx_tlast;
      end
      tx_tready <= tb_link_cycle(DIR) != 0;
    end
  end

  // Receive side: frames from the link, with gaps
  always @(posedge clk) begin
    bit [511:0] data;
    bit [63:0] keep;
    int last;
    int user;
    bit need;
    need = !rx_tvalid;
    tb_link_rx_cycle(DIR, cycle, int'(rx_tvalid && rx_rst_n), int'(rx_tready));
    if (rx_tvalid && rx_tready) begin
      tb_link_rx_taken(DIR, rx_engine_idle);
      if (rx_tlast) rx_last_cycle <= cycle;
      need = 1'b1;
    end
    if (need) begin
      if (tb_link_rx_beat(DIR, cycle, data, keep, last, user) != 0) begin
        rx_tvalid <= 1'b1;
        rx_tdata  <= data;
        rx_tkeep  <= keep;
        rx_tlast  <= last != 0;
        rx_tuser  <= user != 0;
      end else begin
        rx_tvalid <= 1'b0;
      end
    end
    if (!rx_rst_n && rx_tready && cycle != 0)
      fail($sformatf("engine %0d rx_axis_tready high in reset", rx_engine));
  end

endmodule
