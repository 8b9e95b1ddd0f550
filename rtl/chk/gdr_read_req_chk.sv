// Outstanding-request table checker

module gdr_read_req_chk
  import gdr_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              rdreq_sched_alloc_valid,
    input logic                                              sched_rdreq_alloc_valid,
    input logic                                              retx_rdreq_event_valid,
    input logic                                              retx_rdreq_event_ready,
    input ort_event_t                                        retx_rdreq_event,
    input logic                                              retx_rdreq_lookup_valid,
    input logic                                              retx_rdreq_lookup_ready,
    input ort_lookup_t                                       retx_rdreq_lookup,
    input logic                                              rdreq_place_req_valid,
    input logic                                              rdreq_place_req_ready,
    input ort_place_t                                        rdreq_place_req,
    input logic                                              rdreq_place_req_cancel,
    input logic                                              place_rdreq_done_valid,
    input logic        [      ORT_W-1:0]                     place_rdreq_done_entry,
    input logic                                              rdreq_retx_report_valid,
    input logic                                              rdreq_retx_report_ready,
    input ort_report_t                                       rdreq_retx_report,
    input logic                                              rdreq_sched_range_valid,
    input logic                                              rdreq_sched_range_ready,
    input ort_range_t                                        rdreq_sched_range,
    input logic                                              rdreq_init_done,
    input logic        [ORT_ENTRIES-1:0]                     valid_q,
    input logic        [ORT_ENTRIES-1:0]                     killed_q,
    input logic        [ORT_ENTRIES-1:0][     PENDING_W-1:0] pending_q,
    input logic        [      ORT_W-1:0]                     alloc_entry,
    input logic                                              s1_place_accept,
    input logic        [      ORT_W-1:0]                     s1_entry_q,
    input logic                                              retire,
    input logic        [      ORT_W-1:0]                     retire_entry,
    input logic                                              free_in_ready,
    input logic        [ORT_ENTRIES-1:0]                     cpl_match,
    input logic        [ORT_ENTRIES-1:0]                     held_q,
    input logic        [ORT_ENTRIES-1:0]                     waiting_q,
    input logic        [ORT_ENTRIES-1:0]                     failed_q,
    input logic        [ORT_ENTRIES-1:0]                     reported_q,
    input logic                                              release_any,
    input logic        [      ORT_W-1:0]                     release_entry,
    input logic        [ORT_ENTRIES-1:0]                     walk_pending,
    input logic                                              retx_rdreq_range_done_valid,
    input logic        [      ORT_W-1:0]                     retx_rdreq_range_done_entry,
    input logic        [ORT_ENTRIES-1:0]                     hold_q,
    input logic        [ORT_ENTRIES-1:0][RANGE_FLIGHT_W-1:0] range_flight_q
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Inputs hold until taken
  event_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_rdreq_event_valid && !retx_rdreq_event_ready |=> retx_rdreq_event_valid &&
      $stable(
      retx_rdreq_event
  ));

  lookup_held :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_rdreq_lookup_valid && !retx_rdreq_lookup_ready |=> retx_rdreq_lookup_valid &&
      $stable(
      retx_rdreq_lookup
  ));

  // Outputs hold until taken
  place_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_place_req_valid && !rdreq_place_req_ready |=> rdreq_place_req_valid && $stable(
      rdreq_place_req
  ));

  // A cancel flags a placement and stays until taken, because a kill is never undone
  cancel_placement :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_place_req_cancel |-> rdreq_place_req_valid && (rdreq_place_req.kind == PL_PLACE));

  cancel_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_place_req_cancel && !rdreq_place_req_ready |=> rdreq_place_req_cancel);

  report_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_retx_report_valid && !rdreq_retx_report_ready |=> rdreq_retx_report_valid &&
      $stable(
      rdreq_retx_report
  ));

  range_held :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_sched_range_valid && !rdreq_sched_range_ready |=> rdreq_sched_range_valid &&
      $stable(
      rdreq_sched_range
  ));

  // Nothing moves before the free list is filled
  quiet_until_init :
  assert property (@(posedge clk) disable iff (checks_off)
      !rdreq_init_done |-> !rdreq_sched_alloc_valid && !retx_rdreq_event_ready &&
      !rdreq_place_req_valid);

  // Entries are taken only when offered, and the offered one is free
  alloc_offered :
  assert property (@(posedge clk) disable iff (checks_off)
      sched_rdreq_alloc_valid |-> rdreq_sched_alloc_valid);

  offer_free :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_sched_alloc_valid |-> !valid_q[alloc_entry]);

  // Responses are placed only for live entries
  place_live :
  assert property (@(posedge clk) disable iff (checks_off)
      s1_place_accept |-> valid_q[s1_entry_q] && !killed_q[s1_entry_q]);

  // Write counts neither underflow nor wrap
  done_pending :
  assert property (@(posedge clk) disable iff (checks_off)
      place_rdreq_done_valid |-> valid_q[place_rdreq_done_entry] &&
      (pending_q[place_rdreq_done_entry] != '0));

  pending_room :
  assert property (@(posedge clk) disable iff (checks_off)
      s1_place_accept |-> pending_q[s1_entry_q] != '1);

  // An entry retires with no write outstanding
  retire_drained :
  assert property (@(posedge clk) disable iff (checks_off)
      retire |-> valid_q[retire_entry] && (pending_q[retire_entry] == '0));

  // A freed entry always finds room in the free list
  free_room :
  assert property (@(posedge clk) disable iff (checks_off) retire |-> free_in_ready);

  // Only a request that completed OK waits for its ACK, and only a failed one stays reported
  wait_ok :
  assert property (@(posedge clk) disable iff (checks_off)
      waiting_q != '0 |-> (waiting_q & (failed_q | ~valid_q | held_q)) == '0);

  reported_failed :
  assert property (@(posedge clk) disable iff (checks_off)
      (reported_q & ~failed_q & valid_q) == '0);

  // At most one held entry answers a completion entry
  cpl_single :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(cpl_match));

  // A released entry was held or waited for its ACK, and finds room in the free list
  release_held :
  assert property (@(posedge clk) disable iff (checks_off)
      release_any |-> valid_q[release_entry] &&
      (held_q[release_entry] || waiting_q[release_entry]) && free_in_ready);

  logic [ORT_W-1:0] range_entry;

  assign range_entry = rdreq_sched_range.tag[ORT_W-1:0];

  // A range waiting for the scheduler keeps its entry marked, so its QP's round waits
  range_pending :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_sched_range_valid |-> walk_pending[range_entry]);

  // A range that fills a place offers it while its entry holds the place
  range_hold_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_sched_range_valid && rdreq_sched_range.hold.valid |-> hold_q[range_entry]);

  // Ranges on their way to pipeline B neither wrap their count nor execute untaken
  range_flight_room :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_sched_range_valid && rdreq_sched_range_ready |-> range_flight_q[range_entry] != '1);

  range_done_taken :
  assert property (@(posedge clk) disable iff (checks_off)
      retx_rdreq_range_done_valid |-> range_flight_q[retx_rdreq_range_done_entry] != '0);

  // Report OK or the status of a failed write
  report_status :
  assert property (@(posedge clk) disable iff (checks_off)
      rdreq_retx_report_valid |-> rdreq_retx_report.status <= CQS_DMA_ERROR);

endmodule

bind gdr_read_req gdr_read_req_chk u_gdr_read_req_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .rdreq_sched_alloc_valid    (rdreq_sched_alloc_valid),
    .sched_rdreq_alloc_valid    (sched_rdreq_alloc_valid),
    .retx_rdreq_event_valid     (retx_rdreq_event_valid),
    .retx_rdreq_event_ready     (retx_rdreq_event_ready),
    .retx_rdreq_event           (retx_rdreq_event),
    .retx_rdreq_lookup_valid    (retx_rdreq_lookup_valid),
    .retx_rdreq_lookup_ready    (retx_rdreq_lookup_ready),
    .retx_rdreq_lookup          (retx_rdreq_lookup),
    .rdreq_place_req_valid      (rdreq_place_req_valid),
    .rdreq_place_req_ready      (rdreq_place_req_ready),
    .rdreq_place_req            (rdreq_place_req),
    .rdreq_place_req_cancel     (rdreq_place_req_cancel),
    .place_rdreq_done_valid     (place_rdreq_done_valid),
    .place_rdreq_done_entry     (place_rdreq_done_entry),
    .rdreq_retx_report_valid    (rdreq_retx_report_valid),
    .rdreq_retx_report_ready    (rdreq_retx_report_ready),
    .rdreq_retx_report          (rdreq_retx_report),
    .rdreq_sched_range_valid    (rdreq_sched_range_valid),
    .rdreq_sched_range_ready    (rdreq_sched_range_ready),
    .rdreq_sched_range          (rdreq_sched_range),
    .rdreq_init_done            (rdreq_init_done),
    .valid_q                    (valid_q),
    .killed_q                   (killed_q),
    .pending_q                  (pending_q),
    .alloc_entry                (alloc_entry),
    .s1_place_accept            (s1_place_accept),
    .s1_entry_q                 (s1_entry_q),
    .retire                     (retire),
    .retire_entry               (retire_entry),
    .free_in_ready              (free_in_ready),
    .cpl_match                  (cpl_match),
    .held_q                     (held_q),
    .waiting_q                  (waiting_q),
    .failed_q                   (failed_q),
    .reported_q                 (reported_q),
    .release_any                (release_any),
    .release_entry              (release_entry),
    .walk_pending               (walk_pending),
    .retx_rdreq_range_done_valid(retx_rdreq_range_done_valid),
    .retx_rdreq_range_done_entry(retx_rdreq_range_done_entry),
    .hold_q                     (hold_q),
    .range_flight_q             (range_flight_q)
);
