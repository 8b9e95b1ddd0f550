// Retransmission unit definitions

package gdr_retx_pkg;

  import gdr_pkg::*;

  // Every constant is read by some of the unit's modules, not by every top that lints this
  // package
  /* verilator lint_off UNUSEDPARAM */

  // Aux bits of PA_ERROR and PB_ERROR besides the status in bits 7:0
  localparam int unsigned ERR_AUX_STATUS_W = 8;
  localparam int unsigned ERR_AUX_FROM_B = 8;  // raised in pipeline B, not sent back
  localparam int unsigned ERR_AUX_SEND_SIDE = 9;  // the status belongs to a send WQE

  // PSNs the completion walker may pass in one operation
  localparam int unsigned WALK_PSNS = 4;

  // Requester completion opcode of WRITE, SEND and error entries
  localparam logic [7:0] CPL_OPCODE_NONE = 8'hFF;

  // Stages from the execute stage to the job and completion-run queues
  localparam int unsigned LOCATE_STAGES = 5;

  // Bitmap stages between the execute stage and the locator
  localparam int unsigned BITMAP_STAGES = 3;

  // Retransmission bitmaps in the pool
  localparam int unsigned BITMAPS = 256;

  // Selective resends noted in the context line, by PSN[5:0], within this many PSNs of
  // acked_psn
  localparam int unsigned NOTES = 64;
  localparam int unsigned NOTES_W = $clog2(NOTES);

  // Ticks a timer entry of a failed line waits on the wheel before its next expiry
  localparam int unsigned FAILED_TIMER_TICKS = 256;
  /* verilator lint_on UNUSEDPARAM */

  // Work left after the execute stage for one operation, less the ring
  typedef struct packed {
    logic                 job;           // retransmit the PSN in psn
    logic                 lookup;        // ask the request table for the missing ranges of psn
    logic                 sweep;         // the lookup takes every open request up to acked_psn
    logic                 run;           // completion run
    logic                 flush;         // the run ends the QP: entries past the acked WQEs fail
    logic [PSN_W-1:0]     psn;           // PSN to locate
    logic [PSN_W-1:0]     oldest_psn;
    logic [PSN_W-1:0]     send_oldest;   // oldest unacknowledged PSN a job carries
    logic [PSN_W-1:0]     oldest_start;
    logic [WQE_IDX_W-1:0] oldest_wqe;
    logic [PSN_W-1:0]     acked_psn;
    logic [PSN_W-1:0]     next_psn;
    logic [WQE_IDX_W-1:0] sq_send;
    logic [WQE_IDX_W-1:0] run_end;       // one past the last WQE of the run
    logic [7:0]           fail_status;
    logic [3:0]           mtu_shift;
    logic [QPN_W-1:0]     qpn;
    logic [SLOT_W-1:0]    slot;
    logic [CQN_W-1:0]     cqn;
    gdr_peer_t            peer;
    logic [PD_W-1:0]      pd;
    logic [ADDR_W-1:0]    sq_base;
    logic [7:0]           sq_log_size;
  } post_carry_t;

  typedef struct packed {
    logic [WINDOW-1:0] start_ring;
    post_carry_t       carry;
  } post_t;

  // Bitmap work of one operation, decided in the execute stage
  typedef struct packed {
    logic                              write;         // store the merged word
    logic                              fresh;         // borrowed now, old word unused
    logic                              held;          // the QP holds a bitmap
    logic [BMP_W-1:0]                  handle;
    logic [PSN_W-1:0]                  window_start;  // acknowledged PSN
    logic [WINDOW_W:0]                 window_len;    // PSNs sent and unacknowledged
    logic [SACK_RANGES-1:0]            range_valid;
    gdr_sack_range_t [SACK_RANGES-1:0] ranges;
    logic                              search;        // look for holes
    logic [PSN_W-1:0]                  search_start;
    logic [WINDOW_W:0]                 search_len;
    logic                              confirm;
    logic                              confirm_keep;  // before the mark is read
    logic [PSN_W-1:0]                  confirm_psn;
    logic                              resend_test;   // selective resend, dropped if noted
    logic [PSN_W-1:0]                  resend_psn;    // PSN resent for a selective NAK
    logic                              resend_clear;  // a timeout or go-back round starts
    logic                              resend_near;   // also noted in the context line
  } bitmap_op_t;

  // Decisions of the execute stage on received events, rounds and timer expiries
  typedef struct packed {
    // Received event
    logic                   rx_cnp;
    logic                   rx_resp;
    logic                   rx_drop;
    logic                   ack_ok;
    logic                   ack_move;
    logic [PSN_W-1:0]       cum_next;
    logic [PSN_W-1:0]       acked_new;
    logic                   resp_progress;
    logic                   nak_error;
    logic [7:0]             nak_status;
    // Receiver-not-ready wait
    logic                   rnr_passed;
    logic                   rnr_error;
    logic                   rnr_start;
    logic                   rnr_waiting;
    logic [7:0]             rnr_count_base;
    // Marks and bitmap
    logic                   marks_shown;
    logic [SACK_RANGES-1:0] range_inside;
    logic                   borrow;
    logic                   held_after;
    logic [PSN_W-1:0]       sack_end_next;
    logic                   release_ack;
    // Recovery rounds
    logic                   round_active;
    logic                   go_back_now;
    logic                   sack_fallback;
    logic                   ack_round;
    logic [PSN_W-1:0]       round_end_live;
    logic                   hole_round;
    logic                   sel_job;
    logic                   sel_queued;
    logic                   sel_stale;
    logic                   sel_near;
    logic [NOTES-1:0]       notes_kept;
    // Retransmission turn
    logic                   retx_turn;
    logic                   retx_job;
    logic [PSN_W-1:0]       retx_psn;
    logic [PSN_W-1:0]       cursor_after;
    logic                   round_after;
    // Timer expiry
    logic [TMR_W-1:0]       timer_handle;
    logic                   timer_own;
    logic                   timer_free;
    logic                   timer_reinsert;
    logic                   timer_park;
    logic                   timer_timeout;
    logic                   timer_retry_err;
    logic                   timer_rnr_end;
  } recover_t;

  // Completion run: entries for WQEs first to end - 1, OK below ok_end, fail_status at
  // ok_end, FLUSHED above it
  typedef struct packed {
    logic [QPN_W-1:0]     qpn;
    logic [CQN_W-1:0]     cqn;
    logic [WQE_IDX_W-1:0] first;
    logic [WQE_IDX_W-1:0] ok_end;
    logic [WQE_IDX_W-1:0] run_end;
    logic [7:0]           fail_status;
  } cpl_run_t;

  // Timer wheel request, from a timer expiry only
  typedef struct packed {
    logic              insert;    // 1 re-insert, 0 free
    logic [TMR_W-1:0]  handle;
    logic [QPN_W-1:0]  qpn;
    logic [TICK_W-1:0] deadline;
  } timer_req_t;

  // MTU as a shift
  function automatic logic [3:0] mtu_shift_of(logic [7:0] mtu);
    unique case (mtu)
      MTU_1K:  return 4'd10;
      MTU_2K:  return 4'd11;
      default: return 4'd12;
    endcase
  endfunction

endpackage
