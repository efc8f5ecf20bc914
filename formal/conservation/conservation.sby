# Bounded proof of 34 steps: a three-cycle reset, the sweep of 16 cycles and 15 cycles of traffic
[options]
mode bmc
depth 34

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -G RESET_CYCLES=3 --top conservation_proof -F sqm.f conservation_proof.sv
prep -top conservation_proof

[files]
../../rtl/sqm.f
../../rtl/sqm_pkg.sv
../../rtl/sqm_departure_pkg.sv
../../rtl/sqm_ram_1r1w.sv
../../rtl/sqm_fifo.sv
../../rtl/sqm_multiplier.sv
../../rtl/sqm_calendar_mux.sv
../../rtl/sqm_first_set.sv
../../rtl/sqm_calendar_plane.sv
../../rtl/sqm_calendar_search.sv
../../rtl/sqm_calendar.sv
../../rtl/sqm_admission.sv
../../rtl/sqm_loss_calib_divider.sv
../../rtl/sqm_loss_calib_meter.sv
../../rtl/sqm_loss_calib_counter.sv
../../rtl/sqm_loss_calib.sv
../../rtl/sqm_regs.sv
../../rtl/sqm_queue_mem_table.sv
../../rtl/sqm_queue_mem.sv
../../rtl/sqm_virtual_time.sv
../../rtl/sqm_edd.sv
../../rtl/sqm_head_window_entry.sv
../../rtl/sqm_head_window_insert.sv
../../rtl/sqm_head_window_plan.sv
../../rtl/sqm_head_window.sv
../../rtl/sqm_walker.sv
../../rtl/sqm_departure_tx.sv
../../rtl/sqm_departure_fetch.sv
../../rtl/sqm_departure_refresh.sv
../../rtl/sqm_departure_apply.sv
../../rtl/sqm_departure_heads.sv
../../rtl/sqm_departure.sv
../../rtl/sqm_pushout.sv
../../rtl/sqm_top.sv
conservation_proof.sv
