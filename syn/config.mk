export PLATFORM = asap7
export DESIGN_NAME = pls_top
export DESIGN_NICKNAME = pls_top

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(addprefix $(PLS_ROOT)/rtl/,$(shell cat $(PLS_ROOT)/rtl/pls.f))
export SDC_FILE = $(PLS_ROOT)/syn/constraint.sdc
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
