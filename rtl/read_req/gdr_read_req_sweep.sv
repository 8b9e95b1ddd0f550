// Outstanding-request table lookup sweep

module gdr_read_req_sweep
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry state
    input logic [ORT_ENTRIES-1:0]            valid_q,
    input logic [ORT_ENTRIES-1:0]            killed_q,
    input logic [ORT_ENTRIES-1:0]            failed_q,
    input logic [ORT_ENTRIES-1:0]            complete_q,
    input logic [ORT_ENTRIES-1:0]            held_q,
    input logic [ORT_ENTRIES-1:0]            waiting_q,
    input logic [ORT_ENTRIES-1:0][QPN_W-1:0] qpn_q,
    input logic [ORT_ENTRIES-1:0][PSN_W-1:0] psn_q,

    // Lookups and sweeps from the retransmission unit
    input  logic        retx_sweep_lookup_valid,
    output logic        retx_sweep_lookup_ready,
    input  ort_lookup_t retx_sweep_lookup,

    // Single lookups for the response pipeline, with sweep set on those of a sweep
    output logic        sweep_resp_lookup_valid,
    input  logic        sweep_resp_lookup_ready,
    output ort_lookup_t sweep_resp_lookup,

    // QP and hold of the sweep in progress
    output logic                   sweep_busy,
    output logic [      QPN_W-1:0] sweep_qpn,
    output logic [ORDER_SEQ_W-1:0] sweep_hold_seq
);

  localparam int DIST_W = WINDOW_W + 1;
  localparam int STEP_W = $clog2(SWEEP_PSNS);

  logic                   active_q;
  logic                   closing_q;
  logic [ORDER_SEQ_W-1:0] hold_sweep_q;
  logic [      QPN_W-1:0] qpn_sweep_q;
  logic [      PSN_W-1:0] psn_sweep_q;
  logic [      PSN_W-1:0] end_sweep_q;
  logic [ SWEEP_PSNS-1:0][PSN_W-1:0] psn_ahead_q;

  logic                   start;
  logic [     DIST_W-1:0] left;
  logic [ SWEEP_PSNS-1:0] open_at;
  logic                   found;
  logic [     STEP_W-1:0] found_step;
  logic                   post;
  logic                   advance;
  logic [     DIST_W-1:0] step;

  // Take a sweep while none runs, and pass a single lookup in a cycle the sweep leaves free
  assign start = retx_sweep_lookup_valid && retx_sweep_lookup.sweep && !active_q && !closing_q;
  assign retx_sweep_lookup_ready = retx_sweep_lookup.sweep ? (!active_q && !closing_q) :
      (sweep_resp_lookup_ready && !post && !closing_q);

  // Find the open requests among the next SWEEP_PSNS PSNs before the end. Every open request
  // of the QP lies within one window of the sweep, so a request behind it is far away.
  assign left = DIST_W'(end_sweep_q - psn_sweep_q);

  always_comb begin
    open_at = '0;
    for (int e = 0; e < ORT_ENTRIES; e++) begin
      logic [DIST_W-1:0] distance;
      logic              usable;
      distance = DIST_W'(psn_q[e] - psn_sweep_q);
      usable = valid_q[e] && !killed_q[e] && !failed_q[e] && !complete_q[e] && !held_q[e] &&
          !waiting_q[e] && (qpn_q[e] == qpn_sweep_q) && (distance < left);
      for (int k = 0; k < SWEEP_PSNS; k++) begin
        if (usable && (distance == DIST_W'(k))) open_at[k] = 1'b1;
      end
    end
  end

  always_comb begin
    found_step = '0;
    for (int k = SWEEP_PSNS - 1; k >= 0; k--) begin
      if (open_at[k]) found_step = STEP_W'(k);
    end
  end

  assign found = active_q && (open_at != '0);
  assign post = found;

  // Post the first open request found, and pass SWEEP_PSNS PSNs when there is none. A close
  // lookup follows the last post, so the hold of the sweep is let go behind every post.
  assign sweep_resp_lookup_valid = post || closing_q ||
      (retx_sweep_lookup_valid && !retx_sweep_lookup.sweep);

  always_comb begin
    sweep_resp_lookup = retx_sweep_lookup;
    sweep_resp_lookup.sweep = 1'b0;
    sweep_resp_lookup.sweep_end = '0;
    if (post || closing_q) begin
      sweep_resp_lookup.sweep = 1'b1;
      sweep_resp_lookup.close = closing_q;
      sweep_resp_lookup.hold_seq = hold_sweep_q;
      sweep_resp_lookup.qpn = qpn_sweep_q;
      sweep_resp_lookup.psn = psn_ahead_q[found_step];
    end
  end

  assign advance = active_q && (!found || sweep_resp_lookup_ready);
  assign step = found ? DIST_W'(found_step) + 1'b1 : DIST_W'(SWEEP_PSNS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (start || advance) begin
      active_q <= start || (step < left);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_q <= 1'b0;
    end else if ((advance && !(step < left)) || (closing_q && sweep_resp_lookup_ready)) begin
      closing_q <= advance;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      hold_sweep_q <= retx_sweep_lookup.hold_seq;
      qpn_sweep_q  <= retx_sweep_lookup.qpn;
      psn_sweep_q  <= retx_sweep_lookup.psn;
      end_sweep_q  <= retx_sweep_lookup.sweep_end;
    end else if (advance) begin
      psn_sweep_q <= psn_sweep_q + PSN_W'(step);
    end
  end

  // Keep the next PSNs of the sweep ready, so a post selects its PSN and adds nothing in
  // front of the table search
  for (genvar k = 0; k < SWEEP_PSNS; k++) begin : g_ahead
    always_ff @(posedge clk) begin
      if (start) begin
        psn_ahead_q[k] <= retx_sweep_lookup.psn + PSN_W'(k);
      end else if (advance) begin
        psn_ahead_q[k] <= psn_sweep_q + PSN_W'(step + DIST_W'(k));
      end
    end
  end

  assign sweep_busy = active_q || closing_q;
  assign sweep_qpn = qpn_sweep_q;
  assign sweep_hold_seq = hold_sweep_q;

endmodule
