// Outstanding-request table searches

module gdr_read_req_match
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;
(
    // Entry state
    input logic [ORT_ENTRIES-1:0]                valid_q,
    input logic [ORT_ENTRIES-1:0]                killed_q,
    input logic [ORT_ENTRIES-1:0]                failed_q,
    input logic [ORT_ENTRIES-1:0]                complete_q,
    input logic [ORT_ENTRIES-1:0]                held_q,
    input logic [ORT_ENTRIES-1:0]                taken_q,
    input logic [ORT_ENTRIES-1:0]                waiting_q,
    input logic [ORT_ENTRIES-1:0]                resend_q,
    input logic [ORT_ENTRIES-1:0]                acked_q,
    input logic [ORT_ENTRIES-1:0]                swept_q,
    input logic [ORT_ENTRIES-1:0]                drawn_q,
    input logic [ORT_ENTRIES-1:0][ORT_GEN_W-1:0] gen_q,
    input logic [ORT_ENTRIES-1:0][    QPN_W-1:0] qpn_q,
    input logic [ORT_ENTRIES-1:0][    PSN_W-1:0] psn_q,
    input logic [ORT_ENTRIES-1:0][WQE_IDX_W-1:0] wqe_q,
    input logic [ORT_ENTRIES-1:0][ ORT_OP_W-1:0] op_q,
    input logic [ORT_ENTRIES-1:0]                walk_pending,

    // QP of the lookup sweep in progress
    input logic             sweep_busy,
    input logic [QPN_W-1:0] sweep_qpn,

    // Request to send again, by QPN and PSN
    input  ort_lookup_t             retx_rdreq_lookup,
    output logic                    match_look_hit,
    output logic        [ORT_W-1:0] match_look_entry,

    // Open requests of a QP, and the entries its acknowledged PSN has passed
    input  ort_probe_t                       retx_rdreq_probe,
    output ort_probe_hit_t                   rdreq_retx_probe,
    output logic           [ORT_ENTRIES-1:0] match_acked,

    // Retransmission job of a hole
    input  ort_lookup_t retx_rdreq_job_probe,
    output logic        rdreq_retx_job_open,
    output logic        rdreq_retx_job_busy,

    // Completion entry of a WQE
    input  ort_cpl_t                   retx_rdreq_cpl,
    output logic     [ORT_ENTRIES-1:0] match_cpl_hit,
    output logic                       rdreq_retx_cpl_hit,
    output logic     [            7:0] rdreq_retx_cpl_opcode,

    // Request still waiting for a response, by tag, for the range check and for the framer
    input  logic [RTAG_W-1:0] sched_rdreq_open_tag,
    output logic              rdreq_sched_open,
    input  logic [RTAG_W-1:0] framer_rdreq_open_tag,
    output logic              rdreq_framer_open
);

  localparam int DIST_W = WINDOW_W + 1;

  logic unused_sweep;

  // Sweeps are taken apart before the search
  assign unused_sweep = ^{retx_rdreq_lookup.sweep, retx_rdreq_lookup.sweep_end,
      retx_rdreq_lookup.hold_seq, retx_rdreq_job_probe.sweep, retx_rdreq_job_probe.sweep_end,
      retx_rdreq_job_probe.close, retx_rdreq_job_probe.hold_seq};

  // Compare every live entry with the lookup at once
  logic [ORT_ENTRIES-1:0] look_match;

  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_match
    assign look_match[e] = valid_q[e] && !killed_q[e] && !retx_rdreq_lookup.close &&
        (qpn_q[e] == retx_rdreq_lookup.qpn) && (psn_q[e] == retx_rdreq_lookup.psn);
  end

  assign match_look_hit   = |look_match;
  assign match_look_entry = ort_first_entry(look_match);

  // Probe of open requests. A request stays open until it retires or is
  // killed, so the oldest unacknowledged PSN never passes it before its
  // response is complete and written. A request that retired OK and waits for
  // its ACK or completion entry is no longer open.
  logic [ORT_ENTRIES-1:0]             probe_qpn;
  logic [ORT_ENTRIES-1:0]             probe_open;
  logic [ORT_ENTRIES-1:0]             probe_open_any;
  logic [ORT_ENTRIES-1:0]             probe_held;
  logic [ORT_ENTRIES-1:0]             probe_resend;
  logic [ORT_ENTRIES-1:0][DIST_W-1:0] probe_dist;
  logic [     DIST_W-1:0]             probe_job_dist;
  logic [     DIST_W-1:0]             probe_acked_dist;

  // Distances from the base need only the bits of one window
  assign probe_job_dist   = DIST_W'(retx_rdreq_probe.job - retx_rdreq_probe.base);
  assign probe_acked_dist = DIST_W'(retx_rdreq_probe.acked - retx_rdreq_probe.base);

  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_probe
    assign probe_qpn[e] = (qpn_q[e] == retx_rdreq_probe.qpn);
    assign probe_open_any[e] = valid_q[e] && !killed_q[e] && !held_q[e] && !waiting_q[e];
    assign probe_open[e] = probe_open_any[e] && probe_qpn[e];
    assign probe_held[e] = valid_q[e] && !killed_q[e] && (held_q[e] || waiting_q[e]) &&
        probe_qpn[e];
    assign probe_resend[e] = valid_q[e] && !killed_q[e] && waiting_q[e] && probe_qpn[e];
    assign probe_dist[e] = DIST_W'(psn_q[e] - retx_rdreq_probe.base);

    // A retired request may lie below the base, so the ACK test takes the whole PSN
    assign match_acked[e] = retx_rdreq_probe.live && valid_q[e] &&
        (qpn_q[e] == retx_rdreq_probe.qpn) && gdr_psn_before(
        psn_q[e], retx_rdreq_probe.acked
    );
  end

  always_comb begin
    rdreq_retx_probe = '0;
    for (int e = 0; e < ORT_ENTRIES; e++) begin
      for (int k = 0; k < PROBE_PSNS; k++) begin
        if (probe_open[e] && (probe_dist[e] == DIST_W'(k))) rdreq_retx_probe.block[k] = 1'b1;
      end
      if ((probe_open[e] || probe_resend[e]) && (probe_dist[e] == probe_job_dist)) begin
        rdreq_retx_probe.job = 1'b1;
      end
      if (probe_open[e] && (probe_dist[e] < probe_acked_dist)) rdreq_retx_probe.below = 1'b1;
    end
    rdreq_retx_probe.any = |probe_open;
    rdreq_retx_probe.held = |probe_held;
    rdreq_retx_probe.walking = |(walk_pending & probe_qpn) ||
        (sweep_busy && (sweep_qpn == retx_rdreq_probe.qpn));
  end

  // Compare a job's QPN and PSN with every open entry, and with every one that waits for its
  // ACK, which is sent again whole
  logic [ORT_ENTRIES-1:0] job_qpn;
  logic [ORT_ENTRIES-1:0] job_match;

  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_job
    assign job_qpn[e] = (qpn_q[e] == retx_rdreq_job_probe.qpn);
    assign job_match[e] = valid_q[e] && !killed_q[e] && !held_q[e] && job_qpn[e] &&
        (psn_q[e] == retx_rdreq_job_probe.psn);
  end

  assign rdreq_retx_job_open = |job_match;

  // Lookups of the job's QP with ranges still to issue
  assign rdreq_retx_job_busy = |(walk_pending & job_qpn) ||
      (sweep_busy && (sweep_qpn == retx_rdreq_job_probe.qpn));

  // Compare every held entry with the completion at once. Only the last request of a WQE is
  // held, so at most one entry matches.
  for (genvar e = 0; e < ORT_ENTRIES; e++) begin : g_cpl
    assign match_cpl_hit[e] = valid_q[e] && held_q[e] && !taken_q[e] &&
        (qpn_q[e] == retx_rdreq_cpl.qpn) && (wqe_q[e] == retx_rdreq_cpl.wqe_index);
  end

  always_comb begin
    logic [ORT_OP_W-1:0] op;
    op = '0;
    for (int e = 0; e < ORT_ENTRIES; e++) begin
      if (match_cpl_hit[e]) op = op | op_q[e];
    end
    rdreq_retx_cpl_hit = |match_cpl_hit;
    rdreq_retx_cpl_opcode = 8'(op);
  end

  // Request by tag that still wants a range sent: incomplete, or complete and sent again whole
  // while it waits for its ACK. Once the acknowledged PSN has passed the request, only a
  // timeout's sweep or the arrival of its last response sends a range of an incomplete request,
  // so no range of a go-back leaves long after the ACK that covered it.
  function automatic logic tag_open(logic [RTAG_W-1:0] tag_bits);
    ort_tag_t tag;
    tag = ort_tag_t'(tag_bits);
    return (tag.rsvd == '0) && valid_q[tag.entry] && (gen_q[tag.entry] == tag.gen) &&
        !killed_q[tag.entry] && !failed_q[tag.entry] && !held_q[tag.entry] &&
        (!complete_q[tag.entry] || resend_q[tag.entry]) &&
        (!acked_q[tag.entry] || (!complete_q[tag.entry] && (swept_q[tag.entry] ||
        drawn_q[tag.entry])));
  endfunction

  assign rdreq_sched_open  = tag_open(sched_rdreq_open_tag);
  assign rdreq_framer_open = tag_open(framer_rdreq_open_tag);

endmodule
