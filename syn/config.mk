# OpenROAD flow settings for one unit
# KRN_BUILD picks the build (small or reduced for make pnr, large for make synth).
KRN_BUILD ?= small
KRN_UNIT  ?= $(DESIGN_NAME)

# The reduced build has no list of its own. It reads the small list, whose define line is
# dropped below, and takes its define from VERILOG_DEFINES.
KRN_LIST   = $(if $(filter reduced,$(KRN_BUILD)),small,$(KRN_BUILD))

export PLATFORM          = asap7
export DESIGN_NAME      ?= krn_csr
export DESIGN_NICKNAME   = karnal_$(KRN_UNIT)
export KRN_UNIT
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS        = -noabc
export VERILOG_FILES     = $(shell sed -e 's#$${KRN_ROOT}#$(KRN_ROOT)#' -e '/^+/d' $(KRN_ROOT)/rtl/$(KRN_LIST).f)
ifeq ($(KRN_BLOCKS),1)
export VERILOG_FILES    += $(wildcard $(KRN_ROOT)/syn/blocks/*.sv)
endif
export VERILOG_INCLUDE_DIRS = $(KRN_ROOT)/rtl/common $(KRN_ROOT)/rtl/ingress
ifeq ($(KRN_BUILD),small)
export VERILOG_DEFINES   = -DKRN_BUILD_SMALL -DSYNTHESIS
else ifeq ($(KRN_BUILD),reduced)
export VERILOG_DEFINES   = -DKRN_BUILD_REDUCED -DSYNTHESIS
else
export VERILOG_DEFINES   = -DSYNTHESIS
endif

# RAM black boxes of the elaborated krn_tm for make synth, register-file tiles otherwise
ifeq ($(KRN_RAM_BLACKBOX),1)
export SYNTH_CANONICALIZE_TCL = $(KRN_ROOT)/syn/ram_blackbox.tcl
else
KRN_MACROS               = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export VERILOG_DEFINES  += -DKRN_RAM_MACROS
export ADDITIONAL_LEFS   = $(foreach macro,$(KRN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS   = $(foreach macro,$(KRN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
endif

export SDC_FILE          = $(KRN_ROOT)/syn/constraint.sdc
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE    =
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
# The 48 register files of the smaller cell buffer crowd its die at 40%, where one clock
# buffer found no legal site in clock-tree synthesis (DPL-0036).
#
# Their inputs need 50 ps of hold, about four BUFx2 delays at the fast corner, and the hold
# repair of clock-tree synthesis reached its buffer limit on them (RSZ-0060). This layout
# may therefore use the hold buffers of the library (HB1xp67 to HB4xp67, up to 34 ps each),
# which the platform's dont-use pattern for the weak xp cells leaves out along with the rest.
ifeq ($(DESIGN_NAME),krn_pnr_cell_buffer_min)
export CORE_UTILIZATION ?= 30
KRN_WEAK_CELLS = $(eval KRN_WEAK_CELLS := $(shell zcat -f $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_FF_nldm_2*.lib* | \
  sed -n 's/^ *cell *(\([A-Za-z0-9]*\)_ASAP7_75t_R).*/\1_ASAP7*/p' | grep -E 'x1p|xp' | grep -v '^HB' | sort -u))$(KRN_WEAK_CELLS)
override export DONT_USE_CELLS = $(KRN_WEAK_CELLS) SDF* ICG*
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# Layout of one unit. The repair settings are fixed here, so a variable left in the shell
# cannot weaken them.
export POST_FINAL_REPORT_TCL = $(KRN_ROOT)/syn/pnr_report.tcl
export TNS_END_PERCENT   = 100
export SKIP_INCREMENTAL_REPAIR = 0
export SKIP_CTS_REPAIR_TIMING = 0

# Repair hold 20 ps past zero. The register files need 50 ps of hold on every input, and the
# hold slack of a path into them still falls by about 10 ps from the repair to the routed design.
export HOLD_SLACK_MARGIN = 20
