# Cover points

The test plan wants each event below seen at least once by the regression.
`scripts/coverage.sh` reads this table and fails when a row was never hit.

The evidence column says where the count comes from. "cover property" means a
`cover property` of the same name in `dv/coverage/sqm_cover_points.sv`, which
is bound into `sqm_top` by the coverage build only and counted by Verilator's
`--coverage-user`. A file and a code fragment mean the taken arm of the `if`
on the one RTL line that contains the fragment, counted by line and branch
coverage. Internal decisions of the head window are made on local variables
of `always_comb` blocks, which a cover property cannot see, so they use the
second form.

## Admission and discards

| Cover point | Seen when | Evidence |
|---|---|---|
| `cp_full_discard` | a full discard is due and runs in step 3 | cover property |
| `cp_threshold_discard` | a threshold discard is due and runs in step 3 | cover property |
| `cp_threshold_without_low` | the threshold is passed while no low-loss-priority class holds a packet, so no low discard can be made | cover property |
| `cp_fallback_discard` | the wanted loss priority holds no packet and the other one is discarded | cover property |
| `cp_high_discard` | SCP picks the high loss priority on its own | cover property |
| `cp_weight_load` | a new loss weight is loaded | cover property |
| `cp_weight_load_clamps_count` | loading the loss weight clamps CNT | cover property |
| `cp_buffer_full_wait` | a valid descriptor does not fit and waits at the head of the input queue | cover property |
| `cp_jumbo_at_full_mark` | a 36-cell packet is admitted with occupancy exactly at the full mark | cover property |
| `cp_discard_without_credit` | a discard is due but no discard credit is left | cover property |
| `cp_invalid_takes_last_credit` | an invalid descriptor takes the last discard credit from a due pushout | cover property |
| `cp_invalid_unknown_flow` | a descriptor is discarded as `UNKNOWN_FLOW` | cover property |
| `cp_invalid_disabled_flow` | a descriptor is discarded as `DISABLED_FLOW` | cover property |
| `cp_invalid_bad_length` | a descriptor is discarded as `BAD_LENGTH` | cover property |
| `cp_admit_into_empty_class_discard` | a full discard is due in a slot that admits the first packet of an empty class, which is therefore not eligible | cover property |
| `cp_departure_after_pushout` | a pushout in one slot and a departure in the next slot remove from one class | cover property |

## Virtual time and calendar

| Cover point | Seen when | Evidence |
|---|---|---|
| `cp_zone_flip` | a removal from the other zone flips the current zone of a class | cover property |
| `cp_zone_flip_back` | the current zone flips from 1 back to 0 without a restart | cover property |
| `cp_restart_by_departure` | a departure empties its class, which restarts | cover property |
| `cp_restart_by_pushout` | a pushout empties its class, which restarts | cover property |
| `cp_epoch_wrap` | the epoch of a class wraps | cover property |
| `cp_zone_flip_reissue` | the walker state is revisited after a zone flip | rtl/sqm_head_window_plan.sv `if (i_zone_flip && !i_restart) begin` |
| `cp_insert_before_frontier` | an insert lands inside the head window | rtl/sqm_head_window_insert.sv `if (in_window) begin` |
| `cp_insert_into_held_bucket` | an insert joins the bucket of the window entry before it | rtl/sqm_head_window_insert.sv `if (ahead_slot.mark.same[INDEX]) begin` |
| `cp_insert_all_held` | an insert arrives while every other flow of the class is held | rtl/sqm_head_window_insert.sv `end else if (i_inserting && all_held) begin` |
| `cp_append_behind_held_tail` | an insert is appended behind the held tail of its bucket | rtl/sqm_head_window_insert.sv `end else if (i_inserting && behind_tail) begin` |
| `cp_fetch_cancel` | a late restamp before the found buckets cancels the walker's queue | rtl/sqm_head_window_insert.sv `end else if (previous.below[INDEX]) begin` |
| `cp_queue_ahead` | an insert before the found buckets is queued ahead of them | rtl/sqm_head_window_insert.sv `end else if (previous.below[INDEX] && !entry.late) begin` |
| `cp_queue_after_search` | an insert behind the found buckets of an ended search is queued behind them | rtl/sqm_head_window_insert.sv `if ((walk.queue_count != 2'd2) && !entry.late) begin` |
| `cp_stamp_before_late_lister` | a stamp goes before the late restamp that the walker lists next | rtl/sqm_head_window_insert.sv `end else if ((INDEX == 0) && walk.lister_late && walk.lister.same[INDEX]) begin` |
| `cp_window_overflow` | an insert into a full window pushes its last entry out | rtl/sqm_head_window_insert.sv `if (overflow) begin` |
| `cp_weight_change_held` | a weight write reaches a flow held in a head window | cover property |
| `cp_product_refresh` | a weight write reaches a held flow whose next packet already has its finish time, which the refresh replaces | cover property |
| `cp_search_clear_race` | a search reads a bitmap word whose bucket is cleared in the same cycle | rtl/sqm_calendar_search.sv `if (clear_restore) begin` |

## Departure and ports

| Cover point | Seen when | Evidence |
|---|---|---|
| `cp_key_clamped_low` | a class head is more than 2^30 cycles overdue | cover property |
| `cp_key_clamped_high` | a class head is due more than 2^30 cycles ahead | cover property |
| `cp_due_wrap` | a class head is due after the cycle counter wraps | cover property |
| `cp_transmit_stall` | the MAC holds off a valid transmit descriptor | cover property |
| `cp_discard_stall` | the buffer manager holds off a valid discard descriptor | cover property |
| `cp_reset_with_packets` | reset is asserted while packets are buffered | cover property |
