# Slushy-QM on ASAP7

# SQM_SRC is the copy of the repository that the run works from
export DESIGN_NAME = sqm_top
export DESIGN_NICKNAME = sqm
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(SQM_SRC)/rtl/,$(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' $(SQM_SRC)/rtl/sqm.f))
export SDC_FILE = $(SQM_SRC)/syn/constraint.sdc
export VERILOG_TOP_PARAMS = $(SQM_TOP_PARAMS)

# Front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0

# Empty the RAM wrappers and keep them as black boxes
export VERILOG_DEFINES = -DSQM_RAM_BLACKBOX
export SYNTH_CANONICALIZE_TCL = $(SQM_SRC)/syn/blackbox_rams.tcl

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Platform settings
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
