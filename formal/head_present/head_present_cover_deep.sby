# Cover run to the depth of head_present_deep.sby, checked from step 32
[options]
mode cover
depth 60
skip 32
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top head_present_proof -F sqm.f conservation_proof.sv head_present_proof.sv
prep -top head_present_proof
chformal -remove -assert -cover a:src=*conservation_proof.sv*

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
../conservation/conservation_proof.sv
head_present_proof.sv
