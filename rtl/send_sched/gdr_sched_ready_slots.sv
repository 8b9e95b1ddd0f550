// Ready set flags of one slot group

module gdr_sched_ready_slots
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input  slot_flags_t                   flags,
    input  slot_select_t                  select,
    input  slot_hit_t                     hit,
    input  slot_event_t                   event_in,
    output slot_flags_t                   flags_next,
    output logic         [SLOT_GROUP-1:0] ready_open,
    output logic         [SLOT_GROUP-1:0] desired,
    output slot_read_t                    read
);

  logic [SLOT_GROUP-1:0] wb_hot;
  logic [SLOT_GROUP-1:0] evict_hot;
  logic [SLOT_GROUP-1:0] direct_hot;
  logic [SLOT_GROUP-1:0] turn_hot;
  logic [SLOT_GROUP-1:0] poke_pick_hot;
  logic [SLOT_GROUP-1:0] pin_hot;
  logic [SLOT_GROUP-1:0] fence_hot;
  logic [SLOT_GROUP-1:0] wb_write;
  logic [SLOT_GROUP-1:0] doorbell_write;
  logic [SLOT_GROUP-1:0] head_write;
  logic [SLOT_GROUP-1:0] poke_write;
  logic [SLOT_GROUP-1:0] done_write;
  logic [SLOT_GROUP-1:0] retx_done_write;
  logic [SLOT_GROUP-1:0] release_write;
  logic [SLOT_GROUP-1:0] handover_write;
  logic [SLOT_GROUP-1:0] kept;
  logic [SLOT_GROUP-1:0] idle;
  logic [SLOT_GROUP-1:0] head_open;
  logic [SLOT_GROUP-1:0] block_write;
  logic [SLOT_GROUP-1:0] block_value;
  logic [SLOT_GROUP-1:0] poke_clear;
  logic [SLOT_GROUP-1:0] poke_want_write;
  logic [SLOT_GROUP-1:0] inflight_set;
  logic [SLOT_GROUP-1:0] inflight_write;
  logic [SLOT_GROUP-1:0] fence_clear;
  logic [SLOT_GROUP-1:0] fence_write;
  logic [SLOT_GROUP-1:0] timer_write;
  logic [SLOT_GROUP-1:0] atomic_clear;
  logic [SLOT_GROUP-1:0] atomic_write;
  logic [SLOT_GROUP-1:0] rd_wait_write;
  logic [SLOT_GROUP-1:0] rate_write;
  logic [SLOT_GROUP-1:0] pinned_write;
  logic [SLOT_GROUP-1:0] stop_write;
  logic [SLOT_GROUP-1:0] stopped_next;
  logic [SLOT_GROUP-1:0] give_back_set;
  logic [SLOT_GROUP-1:0] give_back_clear;

  // Spread a condition over the group
  function automatic logic [SLOT_GROUP-1:0] all(logic condition);
    return {SLOT_GROUP{condition}};
  endfunction

  // Select the slots of this group
  assign wb_hot = select.wb & all(hit.wb);
  assign evict_hot = select.evict & all(hit.evict);
  assign direct_hot = select.direct & all(hit.direct);
  assign turn_hot = select.turn & all(hit.turn);
  assign poke_pick_hot = select.poke_pick & all(hit.poke_pick);
  assign pin_hot = select.pin & all(hit.pin);
  assign fence_hot = select.fence & all(hit.fence);
  assign wb_write = wb_hot & all(event_in.wb_valid);
  assign doorbell_write = select.doorbell & all(hit.doorbell);
  assign head_write = select.head & all(hit.head);
  assign poke_write = select.poke & all(hit.poke);
  assign done_write = select.done & all(hit.done);
  assign retx_done_write = select.retx_done & all(hit.retx_done);
  assign release_write = select.rate_release & all(hit.rate_release);
  assign handover_write = select.handover & all(hit.handover);
  assign stop_write = select.stop & all(hit.stop);
  assign kept = ~handover_write;

  // Form the candidates for a turn, without the slot being evicted. A turn goes only to a
  // pinned slot, and the pin then holds until the turn is done, so the cache never gives the
  // slot away under a turn. A slot that the cache hands over in this cycle was chosen before
  // its pin arrived, so it takes no turn either.
  assign idle = ~flags.inflight & ~flags.block;
  assign head_open = flags.head_valid & ~flags.timer_wait & ~flags.rd_wait;
  assign ready_open = flags.wants & idle & ~flags.rate_wait & flags.pinned & kept &
      (flags.retx | (head_open & ~flags.fence_wait & ~flags.atomic_wait));
  assign desired = ((flags.wants | flags.holds) & ~flags.block) | flags.inflight;

  // Read the flags at the selected slots
  assign read.wb_idle = |(idle & wb_hot);
  assign read.wb_head_open = |(head_open & wb_hot);
  assign read.wb_atomic_wait = |(flags.atomic_wait & wb_hot);
  assign read.wb_fence_wait = |(flags.fence_wait & wb_hot);
  assign read.wb_holds = |(flags.holds & wb_hot);
  assign read.wb_head_valid = |(flags.head_valid & wb_hot);
  assign read.direct_idle = |(idle & direct_hot);
  assign read.evict_inflight = |(flags.inflight & evict_hot);
  assign read.evict_qpn_known = |(flags.qpn_known & evict_hot);
  assign read.evict_stopped = |(flags.stopped & evict_hot);
  assign read.turn_retx = |(flags.retx & turn_hot);
  assign read.pin_desired = |(desired & pin_hot);
  assign read.wb_pinned = |(flags.pinned & kept & wb_hot);
  assign read.doorbell_pinned = |(flags.pinned & doorbell_write);

  // Block from the flush until the repoke, or until the next write-back or doorbell
  assign block_write = wb_write | doorbell_write | (evict_hot & all(
      event_in.flush_take || event_in.repoke_push
  ));
  assign block_value = evict_hot & all(event_in.flush_take && event_in.evict_known);

  // Clear a poke once it is taken. A write-back of a stopped QP asks for no refetch, because
  // its table state fetches nothing until a doorbell or turn finds the QP live.
  assign poke_clear = poke_pick_hot & all(event_in.poke_take);
  assign poke_want_write = (wb_write & ~stopped_next & all(
      event_in.wb_poke
  )) | poke_write | poke_clear;

  // Mark a slot in flight from its turn until its packet is done
  assign inflight_set = (turn_hot & all(
      event_in.turn_take
  )) | (wb_hot & all(
      event_in.bypass
  )) | (direct_hot & all(
      event_in.direct_take
  ));
  assign inflight_write = done_write | retx_done_write | inflight_set;

  // Hold a fenced head until nothing is outstanding
  assign fence_clear = wb_write & all(event_in.wb_fence_clear);
  assign fence_write = (fence_hot & all(event_in.fence_valid)) | fence_clear;

  // Hold a QP refused for want of a timer entry until the wheel offers one again
  assign timer_write = all(event_in.timer_alloc) | (fence_hot & all(event_in.timer_wait_valid));

  // Hold an atomic head until the fourth atomic back has its response, which a later write of
  // the REQ shows
  assign atomic_clear = wb_write & all(event_in.wb_atomic_clear);
  assign atomic_write = (fence_hot & all(event_in.atomic_wait_valid)) | atomic_clear;

  // Hold a READ or atomic head refused for want of a request entry until one is offered
  assign rd_wait_write = all(event_in.rd_alloc) | (fence_hot & all(event_in.rd_wait_valid));

  // Hold a limited QP after each write until the limiter has brought its bucket up to date,
  // so no turn reads a grant older than the context
  assign rate_write = release_write | wb_write;

  // Follow whether the QP is stopped. Every operation reports it, and a write-back that sets the
  // REQ error bit stops the QP too, because the operation that raised the error reported the
  // QP live at its execute stage.
  assign stopped_next = (slot_update(
      flags.stopped, stop_write, all(event_in.stop)
  ) | (wb_write & all(
      event_in.wb_error
  ))) & kept;

  // Poke a QP that stops while it holds WQEs, and a stopped QP whose table answer still shows
  // WQEs held. The poke executes behind every operation that came before the stop, and the
  // table then releases the slot's entries. A table answer for an operation that found the QP
  // live can come after the stop, so the edge alone would miss it.
  assign give_back_set = stopped_next & ((~flags.stopped & flags.holds) | (head_write & all(
      event_in.head_holds
  ))) & (flags.qpn_known | wb_write);
  assign give_back_clear = poke_pick_hot & all(event_in.poke_take);

  // Follow the wanted set with the pins, and pin a doorbell's slot at once
  assign pinned_write = (pin_hot & all(
      event_in.pin_valid
  )) | (doorbell_write & all(
      event_in.doorbell_pin
  ));

  // Load the written flags. Where two events meet at one slot, the later rule of each
  // group above wins. A doorbell counts as held WQEs until the table answers it, so the
  // slot stays pinned from the doorbell's execute stage on. A hand-over clears every flag
  // but the pin, which follows the wanted set as usual.
  assign flags_next.wants = slot_update(flags.wants, wb_write, all(event_in.wb_wants)) & kept;
  assign flags_next.retx = slot_update(flags.retx, wb_write, all(event_in.wb_retx)) & kept;
  assign flags_next.qpn_known = (flags.qpn_known | wb_write) & kept;
  assign flags_next.holds = slot_update(
      slot_update(flags.holds, head_write, all(event_in.head_holds)), doorbell_write, '1
  ) & kept;
  assign flags_next.head_valid = slot_update(
      flags.head_valid, head_write, all(event_in.head_valid)
  ) & kept;
  assign flags_next.block = slot_update(flags.block, block_write, block_value) & kept;
  assign flags_next.poke_want = slot_update(flags.poke_want, poke_want_write, ~poke_clear) & kept;
  assign flags_next.inflight = slot_update(flags.inflight, inflight_write, inflight_set) & kept;
  assign flags_next.fence_wait = slot_update(flags.fence_wait, fence_write, ~fence_clear) & kept;
  assign flags_next.timer_wait = slot_update(
      flags.timer_wait, timer_write, all(!event_in.timer_alloc)
  ) & kept;
  assign flags_next.atomic_wait = slot_update(
      flags.atomic_wait, atomic_write, ~atomic_clear
  ) & kept;
  assign flags_next.rd_wait = slot_update(
      flags.rd_wait, rd_wait_write, all(!event_in.rd_alloc)
  ) & kept;
  assign flags_next.rate_wait = slot_update(
      flags.rate_wait, rate_write, wb_write & all(event_in.wb_rate_limited)
  ) & kept;
  assign flags_next.stopped = stopped_next;
  assign flags_next.give_back = (slot_update(
      flags.give_back, give_back_clear, '0
  ) | give_back_set) & kept;
  assign flags_next.pinned = slot_update(
      flags.pinned, pinned_write, desired | (doorbell_write & all(event_in.doorbell_pin))
  );

endmodule
