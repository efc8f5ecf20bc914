# Cover runs of the narrowed harness on two fixed traces
# The assertions become assumptions, which conservation_narrow_deep.sby proves to its depth.
[tasks]
restart
departure

[options]
mode cover
depth 40
vcd off

[engines]
smtbmc --nopresat --nomem bitwuzla

[script]
restart: read_slang -D SYNTHESIS -D FORMAL -G TRANSFERS=17 -G FLOWS=32'h0000fc31 -G JUMBOS=32'h00003be0 -G STEPS=40 -G TX_READY=64'h000000d800000000 -G DISC_READY=64'h000000fdbfffdffe --top conservation_trace_proof -F sqm.f conservation_proof.sv conservation_narrow_proof.sv conservation_trace_proof.sv
departure: read_slang -D SYNTHESIS -D FORMAL -G TRANSFERS=17 -G FLOWS=32'h0000b091 -G JUMBOS=32'h0000eba0 -G STEPS=40 -G TX_READY=64'h0000000400000000 -G DISC_READY=64'h000000fffaf67ffe --top conservation_trace_proof -F sqm.f conservation_proof.sv conservation_narrow_proof.sv conservation_trace_proof.sv
prep -top conservation_trace_proof
flatten
chformal -lower
chformal -assert -assert2assume
sim -clock clk -n 125 -w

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
conservation_narrow_proof.sv
conservation_trace_proof.sv
