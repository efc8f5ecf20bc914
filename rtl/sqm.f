sqm_pkg.sv
sqm_departure_pkg.sv
sqm_ram_1r1w.sv
sqm_fifo.sv
sqm_multiplier.sv
sqm_calendar_mux.sv
sqm_first_set.sv
sqm_calendar_plane.sv
sqm_calendar_search.sv
sqm_calendar.sv
sqm_admission.sv
sqm_loss_calib_divider.sv
sqm_loss_calib_meter.sv
sqm_loss_calib_counter.sv
sqm_loss_calib.sv
sqm_regs.sv
sqm_queue_mem_table.sv
sqm_queue_mem.sv
sqm_virtual_time.sv
sqm_edd.sv
sqm_head_window_entry.sv
sqm_head_window_insert.sv
sqm_head_window_plan.sv
sqm_head_window.sv
sqm_walker.sv
sqm_departure_tx.sv
sqm_departure_fetch.sv
sqm_departure_refresh.sv
sqm_departure_apply.sv
sqm_departure_heads.sv
sqm_departure.sv
sqm_pushout.sv
sqm_top.sv
