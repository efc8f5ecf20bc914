# Slushy-QM on ASAP7

# SQM_SRC is the copy of the repository that the run works from, SQM_TOP the
# module synthesized as top (sqm_top or one unit)
export DESIGN_NAME = $(SQM_TOP)
export DESIGN_NICKNAME = sqm
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(SQM_SRC)/rtl/,$(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' $(SQM_SRC)/rtl/sqm.f))
export SDC_FILE = $(SQM_SRC)/syn/constraint.sdc
export VERILOG_TOP_PARAMS = $(SQM_TOP_PARAMS)

# Front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Empty the RAM wrappers and keep the units of sqm_top as modules of their own
# The flow's hierarchical mode is left off, because it keeps every submodule
# above a size limit as well. canonicalize.tcl marks the units only.
export VERILOG_DEFINES = -DSQM_RAM_BLACKBOX
export SYNTH_CANONICALIZE_TCL = $(SQM_SRC)/syn/canonicalize.tcl
export SYNTH_HIERARCHICAL = 0

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Platform settings
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
