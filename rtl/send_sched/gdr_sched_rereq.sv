// Missing READ and atomic ranges sent again

module gdr_sched_rereq
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_read_req_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Ranges of the request table
    input  logic       rdreq_sched_range_valid,
    output logic       rdreq_sched_range_ready,
    input  ort_range_t rdreq_sched_range,

    // Operation on pipeline B, which brings the peer and the oldest PSN
    output logic       rereq_op_valid,
    input  logic       rereq_op_ready,
    output gdr_pb_op_t rereq_op,

    // Executed ranges, dropped when the QP is no longer live
    input logic        exec_rereq_valid,
    input logic        exec_rereq_seen,
    input reread_job_t exec_rereq,

    // Retransmission jobs of the retransmission unit
    input  logic        retx_sched_job_valid,
    output logic        retx_sched_job_ready,
    input  gdr_tx_job_t retx_sched_job,

    // Jobs that read their WQE again
    output logic        reread_valid,
    input  logic        reread_ready,
    output reread_job_t reread,

    // Jobs with their WQE read again, on their way to the transmit side
    input  logic     fetch_tx_job_valid,
    output logic     fetch_tx_job_ready,
    input  job_wqe_t fetch_tx_job,
    output logic     rereq_front_job_valid,
    input  logic     front_rereq_job_ready,
    output job_wqe_t rereq_front_job,

    // Order of the jobs as they were made
    input  logic order_rereq_retx_first,
    input  logic order_rereq_range_first,
    output logic rereq_order_retx_take,
    output logic rereq_order_range_take,
    output logic rereq_order_drop,

    // Whether the request table still waits for a response under a tag
    output logic [RTAG_W-1:0] sched_rdreq_open_tag,
    input  logic              rdreq_sched_open,

    // Whether the first response of a range has arrived, answered a cycle later
    output logic              sched_rdreq_check_valid,
    output logic [RTAG_W-1:0] sched_rdreq_check_tag,
    output logic [      31:0] sched_rdreq_check_offset,
    input  logic              rdreq_sched_check_have
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  // FIFO status not needed here, the pushes are bounded by credits
  logic                      queue_in_ready;
  logic                      queue_almost_full;
  logic                      unused_fifo_status;

  logic        [COUNT_W-1:0] in_pipe;
  logic        [COUNT_W-1:0] queue_count;
  logic                      credit;
  logic                      op_take;
  send_aux_t                 aux;
  logic                      queue_valid;
  logic                      queue_pop;
  reread_job_t               queue_head;
  logic                      locked;
  logic                      pick_rereq_q;
  logic                      pick_rereq;
  logic                      retx_turn;

  // Issue a range only while the queue has room for every range already issued
  assign credit = (COUNT_W + 1)'(in_pipe) + (COUNT_W + 1)'(queue_count) < (COUNT_W + 1)'(DEPTH);
  assign rereq_op_valid = init_done && rdreq_sched_range_valid && credit;
  assign op_take = rereq_op_valid && rereq_op_ready;
  assign rdreq_sched_range_ready = op_take;

  always_comb begin
    aux = '0;
    aux.rereq = 1'b1;
    aux.opcode = (rdreq_sched_range.kind == ORT_ATOMIC) ? WQE_OP_W'(WQE_CMP_SWAP) :
        WQE_OP_W'(WQE_READ);
    rereq_op = '0;
    rereq_op.kind = PB_SEND;
    rereq_op.qpn = rdreq_sched_range.qpn;
    rereq_op.aux = AUX_W'(aux);
    rereq_op.rx.ext.raw[EXT_W-1-:$bits(ort_range_t)] = rdreq_sched_range;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pipe <= '0;
    end else begin
      in_pipe <= in_pipe + COUNT_W'(op_take) - COUNT_W'(exec_rereq_seen);
    end
  end

  gdr_fifo #(
      .T    (reread_job_t),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (exec_rereq_valid),
      .in_ready   (queue_in_ready),
      .in_data    (exec_rereq),
      .out_valid  (queue_valid),
      .out_ready  (queue_pop),
      .out_data   (queue_head),
      .count      (queue_count),
      .almost_full(queue_almost_full)
  );

  // Take the older of the two heads. The choice holds until it is taken, so the payload never
  // changes under a stalled valid.
  assign pick_rereq = locked ? pick_rereq_q : order_rereq_range_first;
  assign retx_turn = init_done && (locked || order_rereq_retx_first);
  assign reread_valid = pick_rereq ? queue_valid : retx_sched_job_valid && retx_turn;

  always_comb begin
    reread = queue_head;
    if (!pick_rereq) begin
      reread.job = retx_sched_job;
      reread.rd  = '0;
    end
  end

  assign queue_pop = pick_rereq && queue_valid && reread_ready;
  assign retx_sched_job_ready = !pick_rereq && reread_ready && retx_turn;
  assign rereq_order_retx_take = retx_sched_job_valid && retx_sched_job_ready;
  assign rereq_order_range_take = queue_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked <= 1'b0;
      pick_rereq_q <= 1'b0;
    end else begin
      locked <= reread_valid && !reread_ready;
      pick_rereq_q <= pick_rereq;
    end
  end

  // Drop a range whose request completed, failed or was killed while its WQE was read again,
  // or whose first response has arrived meanwhile, because the range was found missing long
  // before it reaches the wire. A retransmission that found a READ or atomic WQE is dropped
  // too, since only the table resends an open request and a request sent without its tag and
  // length is refused by the peer.
  logic     check_valid_q;
  logic     check_first_q;
  logic     check_have_q;
  job_wqe_t check_job_q;
  logic     check_have;
  logic     check_take;
  logic     check_leave;
  logic     stale;

  // Look the range up as it enters the check stage
  assign fetch_tx_job_ready = fetch_tx_job_valid && (!check_valid_q || check_leave);
  assign check_take = fetch_tx_job_ready;
  assign sched_rdreq_check_valid = check_take && fetch_tx_job.rd.valid && fetch_tx_job.rd.rereq;
  assign sched_rdreq_check_tag = fetch_tx_job.rd.tag;
  assign sched_rdreq_check_offset = fetch_tx_job.rd.offset;

  // Keep the answer while the transmit side stalls
  assign check_have = check_first_q ? rdreq_sched_check_have : check_have_q;

  assign sched_rdreq_open_tag = check_job_q.rd.tag;
  assign stale = check_job_q.rd.valid && (!check_job_q.rd.rereq || !rdreq_sched_open ||
      check_have);
  assign rereq_front_job_valid = check_valid_q && !stale;
  assign rereq_front_job = check_job_q;
  assign check_leave = check_valid_q && (stale || front_rereq_job_ready);
  assign rereq_order_drop = check_valid_q && stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      check_first_q <= 1'b0;
    end else begin
      if (check_take || check_leave) check_valid_q <= check_take;
      check_first_q <= check_take;
    end
  end

  always_ff @(posedge clk) begin
    if (check_take) check_job_q <= fetch_tx_job;
    if (check_first_q) check_have_q <= rdreq_sched_check_have;
  end

  assign unused_fifo_status = ^{queue_in_ready, queue_almost_full};

endmodule
