// READ and atomic requests of the execute stage

module gdr_sched_rd_req
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
  import gdr_read_req_pkg::*;
(
    input logic rereq_valid,

    // The execute bundle is passed whole
    /* verilator lint_off UNUSEDSIGNAL */
    input gdr_pb_exec_t ctx_exec_b,
    input send_aux_t    send_aux,
    /* verilator lint_on UNUSEDSIGNAL */

    // Outstanding-request entry offered by the table
    input logic [RTAG_W-1:0] rdreq_sched_alloc_tag,

    // Request of the head WQE
    output logic                    rd_op,
    output logic                    rd_atomic,
    output logic                    rd_window_closed,
    output logic                    rd_last,
    output logic       [MLEN_W-1:0] rd_step,
    output logic       [ PSN_W-1:0] rd_packets_before,
    output rd_fields_t              rd_fields,
    output ort_alloc_t              rd_alloc,
    output logic       [       3:0] rd_atomic_valid_next,
    output logic       [      31:0] rd_atomic_psn_next,

    // Missing range sent again
    output logic        rereq_live,
    output reread_job_t rereq_job,
    output gdr_hold_t   rereq_hold
);

  localparam int REQ_MTUS_SHIFT = 8;

  gdr_req_t                  req;
  gdr_cfg_t                  cfg;
  logic       [WQE_OP_W-1:0] wqe_op;
  logic       [  MLEN_W-1:0] remaining;
  logic       [         3:0] mtu_shift;
  logic       [         4:0] step_shift;
  logic       [  MLEN_W-1:0] request_len;
  ort_range_t                range;
  logic                      unused_range;

  assign req = ctx_exec_b.req;
  assign cfg = ctx_exec_b.cfg;
  assign wqe_op = {1'b0, send_aux.opcode[WQE_OP_W-2:0]};
  assign rd_op = wqe_op_rd(wqe_op);
  assign rd_atomic = wqe_op_atomic(wqe_op);
  assign rd_window_closed = rd_atomic && atomic_window_closed(req);

  // Split a READ at 256 MTUs, one request and one entry for each piece
  assign mtu_shift = ort_mtu_shift(cfg.mtu);
  assign step_shift = 5'(mtu_shift) + 5'(REQ_MTUS_SHIFT);
  assign rd_step = MLEN_W'(1) << step_shift;
  assign remaining = send_aux.len - req.wqe_offset;
  assign rd_last = rd_atomic || (remaining <= rd_step);
  assign request_len = rd_atomic ? MLEN_W'(ATOMIC_BYTES) : rd_last ? remaining : rd_step;
  assign rd_packets_before = PSN_W'(req.wqe_offset >> step_shift);

  // Take the offered entry with the request
  always_comb begin
    rd_alloc.qpn = ctx_exec_b.op.qpn;
    rd_alloc.psn = req.next_psn;
    rd_alloc.wqe_index = req.sq_send;
    rd_alloc.kind = rd_atomic ? ORT_ATOMIC : ORT_READ;
    rd_alloc.mtu = cfg.mtu;
    rd_alloc.last_index = (request_len == '0) ? '0 : RESP_IDX_W'((request_len - 1'b1) >> mtu_shift);
    rd_alloc.len = REQ_LEN_W'(request_len);
    rd_alloc.start = rd_atomic ? '0 : req.wqe_offset;
    rd_alloc.opcode = 8'(wqe_op);
    rd_alloc.wqe_last = rd_last;
  end

  always_comb begin
    rd_fields.valid = rd_op;
    rd_fields.rereq = 1'b0;
    rd_fields.tag = rdreq_sched_alloc_tag;
    rd_fields.len = request_len;
    rd_fields.offset = '0;
  end

  // Remember bits 7:0 of the PSN of each of the last four atomics
  assign rd_atomic_valid_next = {req.atomic_valid[2:0], 1'b1};
  assign rd_atomic_psn_next = {req.atomic_psn[23:0], req.next_psn[7:0]};

  // A missing range goes out under its original PSN and tag, and the WQE is read again for
  // the remote address and key. It takes no PSN and no window space.
  assign range = ort_range_t'(ctx_exec_b.op.rx.ext.raw[EXT_W-1-:$bits(ort_range_t)]);
  assign unused_range = ^range.qpn;
  assign rereq_live = rereq_valid && (cfg.state == QPS_READY) && !req.error;
  assign rereq_hold = range.hold;

  always_comb begin
    rereq_job = '0;
    rereq_job.job.retx = 1'b0;
    rereq_job.job.qpn = ctx_exec_b.op.qpn;
    rereq_job.job.slot = ctx_exec_b.slot;
    rereq_job.job.opcode = (range.kind == ORT_ATOMIC) ? OP_CMP_SWAP : OP_READ_REQ;
    rereq_job.job.ack_req = 1'b1;
    rereq_job.job.psn = range.psn;
    rereq_job.job.oldest_psn = req.oldest_psn;
    rereq_job.job.wqe_index = range.wqe_index;
    rereq_job.job.msg_offset = range.start + range.offset;
    rereq_job.job.pay_len = '0;
    rereq_job.job.peer = gdr_peer_from_cfg(cfg);
    rereq_job.job.pd = cfg.pd;
    rereq_job.job.sq_base = cfg.sq_base;
    rereq_job.job.sq_log_size = cfg.sq_log_size;
    rereq_job.rd.valid = 1'b1;
    rereq_job.rd.rereq = 1'b1;
    rereq_job.rd.tag = range.tag;
    rereq_job.rd.len = range.len;
    rereq_job.rd.offset = range.offset;
  end

endmodule
