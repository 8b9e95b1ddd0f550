// Rate limiter definitions

package gdr_rate_pkg;

  import gdr_pkg::*;

  // Each constant is read by some of the limiter's modules, not by every top that lints
  // this package
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned RATE_W = 32;
  localparam int unsigned LEVEL_W = 34;  // signed level with room for the refill
  localparam int unsigned CHARGE_W = 16;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned PACE_W = 6;  // pacing wheel of 64 ticks
  localparam int unsigned PACE_SPAN = 2 ** PACE_W;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned MUL_STAGES = 2;
  localparam int unsigned LIMIT_STAGES = 10;  // write-back to grant, release and insert
  /* verilator lint_on UNUSEDPARAM */

  // Bucket fields of REQ as the limiter keeps them for a slot
  typedef struct packed {
    logic [QPN_W-1:0]    qpn;
    logic                rate_cut;
    logic [SEQ_W-1:0]    seq;
    logic [RATE_W-1:0]   tokens;
    logic [CHARGE_W-1:0] charge;
    logic [TICK_W-1:0]   refill_time;
    logic [RATE_W-1:0]   rate;
    logic [TICK_W-1:0]   rate_time;
  } gdr_rate_bucket_t;

  // Bucket of a QP brought forward to a tick, which the next packet takes into REQ
  typedef struct packed {
    logic              valid;
    logic              open;       // the QP may start a packet
    logic [QPN_W-1:0]  qpn;
    logic [SEQ_W-1:0]  seq;        // rate_seq the grant was computed from
    logic [RATE_W-1:0] tokens;     // level at stamp, earlier charges taken
    logic [TICK_W-1:0] stamp;
    logic [RATE_W-1:0] rate;       // 0 once the rate has recovered
    logic [TICK_W-1:0] rate_time;
  } gdr_rate_grant_t;

  localparam int unsigned GRANT_W = $bits(gdr_rate_grant_t);

  // Reads a few fields of a whole context part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic gdr_rate_limited(gdr_req_t req);
    return (req.rate != '0) || req.rate_cut;
  endfunction

  function automatic gdr_rate_bucket_t gdr_rate_bucket_of(gdr_req_t req, logic [QPN_W-1:0] qpn);
    gdr_rate_bucket_t bucket;
    bucket.qpn = qpn;
    bucket.rate_cut = req.rate_cut;
    bucket.seq = req.rate_seq;
    bucket.tokens = req.tokens;
    bucket.charge = req.charge;
    bucket.refill_time = req.refill_time;
    bucket.rate = req.rate;
    bucket.rate_time = req.rate_time;
    return bucket;
  endfunction

  function automatic logic gdr_rate_fresh(gdr_req_t req, gdr_rate_grant_t grant,
                                          logic [QPN_W-1:0] qpn);
    return grant.valid && (grant.qpn == qpn) && (grant.seq == req.rate_seq);
  endfunction

  // Turns carry their grant in the extension of the unused receive event, and only PB_SEND
  // takes it
  function automatic gdr_rate_grant_t gdr_rate_grant_of(gdr_pb_op_t op);
    return gdr_rate_grant_t'(op.rx.ext.raw[GRANT_W-1:0]);
  endfunction

  // Start a packet of len bytes: take a fresh grant whole, else add to the charge. Only
  // copies and a short add are made here, so the bucket stays out of the execute loop.
  function automatic gdr_req_t gdr_rate_charge(gdr_req_t req, gdr_rate_grant_t grant,
                                               logic fresh, logic [PLEN_W-1:0] len);
    gdr_req_t          next;
    logic [CHARGE_W:0] charge_sum;
    next = req;
    charge_sum = (CHARGE_W + 1)'(req.charge) + (CHARGE_W + 1)'(len);
    if (fresh && gdr_rate_limited(req)) begin
      next.tokens = grant.tokens;
      next.refill_time = grant.stamp;
      next.rate = grant.rate;
      next.rate_time = grant.rate_time;
      next.rate_cut = 1'b0;
      next.rate_seq = req.rate_seq + 1'b1;
      next.charge = CHARGE_W'(len);
    end else if (gdr_rate_limited(req)) begin
      next.charge = charge_sum[CHARGE_W] ? '1 : charge_sum[CHARGE_W-1:0];
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Record a CNP. The cut itself is made by the limiter before the next packet.
  function automatic gdr_req_t gdr_rate_cnp(gdr_req_t req, logic [TICK_W-1:0] now);
    gdr_req_t next;
    next = req;
    next.rate_cut = 1'b1;
    next.rate_time = now;
    next.rate_seq = req.rate_seq + 1'b1;
    return next;
  endfunction

endpackage
