[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top calendar_proof sqm_pkg.sv sqm_calendar_mux.sv sqm_first_set.sv sqm_calendar_plane.sv sqm_calendar_search.sv sqm_calendar.sv calendar_proof.sv
prep -top calendar_proof

[files]
../../rtl/sqm_pkg.sv
../../rtl/sqm_calendar_mux.sv
../../rtl/sqm_first_set.sv
../../rtl/sqm_calendar_plane.sv
../../rtl/sqm_calendar_search.sv
../../rtl/sqm_calendar.sv
calendar_proof.sv
