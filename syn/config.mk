# OpenROAD-flow-scripts design config for one Mardin-CR unit (outside CI).
# Used by `make synth` / `make pnr` of the top Makefile, which set
#   MRD_ROOT    repository root
#   MRD_UNIT    top module (default mrd_nco)
#   MRD_PARAMS  top parameters as "NAME VALUE ..." (default "PARALLEL 16")
# and run the flow in build/syn/<unit>.

MRD_ROOT   ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MRD_UNIT   ?= mrd_nco
MRD_PARAMS ?= PARALLEL 16

export PLATFORM         = asap7
export DESIGN_NAME      = $(MRD_UNIT)
mrd_space := $(subst ,, )
export DESIGN_NICKNAME  = $(MRD_UNIT)_$(subst $(mrd_space),_,$(strip $(MRD_PARAMS)))

# All RTL of rtl/mrd.f (and the .f files it includes), in order; slang keeps the
# hierarchy under DESIGN_NAME and drops the rest
mrd_expand_f = f() { local prev=; for w in $$(sed -e 's|//.*||' "$$1"); do \
  case "$$prev" in -f|-F) f "$$w";; *) case "$$w" in -f|-F) ;; *) echo "$$w";; esac;; esac; prev=$$w; done; }; \
  cd $(MRD_ROOT) && f rtl/mrd.f
export VERILOG_FILES      = $(addprefix $(MRD_ROOT)/,$(shell $(mrd_expand_f)))
export VERILOG_TOP_PARAMS = $(MRD_PARAMS)
export SDC_FILE           = $(MRD_ROOT)/syn/constraint.sdc

# Constant tables are read as ROMs, which the flow's memory check counts.  The
# largest is the skew filter row lookup of mrd_fe_skew (18,816 bits as Yosys
# infers it), so allow 32,768.  RAMs over 4,096 bits never reach this check,
# mrd_ram_1p / mrd_ram_1r1w map them to macros.
export SYNTH_MEMORY_MAX_BITS = 32768

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Hierarchical synthesis keeps every module, so a module instantiated many
# times with one parameter set is mapped once.  MRD_BLACKBOXES leaves modules
# out (mrd_eq is synthesized without its mrd_eq_mac, which is run on its own
# as a one-slot slice).
MRD_HIER       ?= 1
MRD_BLACKBOXES ?=
export SYNTH_HIERARCHICAL      = $(MRD_HIER)
export SYNTH_MINIMUM_KEEP_SIZE = 0
export SYNTH_BLACKBOXES        = $(MRD_BLACKBOXES)
export SYNTH_CANONICALIZE_TCL  = $(if $(filter 1,$(MRD_HIER)),$(MRD_ROOT)/syn/dedup.tcl)
export MRD_ROOT

# RAM macros that rtl/common/mrd_ram_1p.sv and mrd_ram_1r1w.sv may instantiate
MRD_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
             fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
             fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
             fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS  = $(foreach m,$(MRD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(MRD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Timing corners: worst case for the flow, worst and best case for reports
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired at both corners on estimated parasitics, and routing moves
# the slack by a few ps (mrd_ctl at 16 missed by 0.25 ps at FF without a margin,
# mrd_fest_slice by 2.5 ps with 20 ps, mrd_ted by 5.6 ps on 39 input ports)
MRD_HOLD_MARGIN_mrd_fest_slice = 40
MRD_HOLD_MARGIN_mrd_ted = 40
export HOLD_SLACK_MARGIN ?= $(or $(MRD_HOLD_MARGIN_$(MRD_UNIT)),20)

# Buffers the hold repair after CTS may add, in percent of the instances.
# mrd_pilot_slice has 1,408 output ports straight from its stage-one
# registers, and with zero hold budgets each takes about five buffers against
# the latency that spans both corners (two thirds of the instances).
MRD_HOLD_BUFFER_PERCENT_mrd_pilot_slice = 70
export MRD_HOLD_BUFFER_PERCENT = $(or $(MRD_HOLD_BUFFER_PERCENT_$(MRD_UNIT)),30)

# The port delays refer to a virtual clock that takes the latency of our own
# tree after CTS, so the flow's repair after CTS runs in that step instead
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(MRD_ROOT)/syn/cts_io_latency.tcl

# mrd_pilot_slice places its port logic and hold buffers in a ring along the
# die edge. With a port per word register bit it left global routing congested
# at 40% and at 30%, so its wrapper loads those registers from one symbol port
# per polarization, and the core stays at 30% for the output hold buffers.
MRD_CORE_UTILIZATION_mrd_pilot_slice = 30
export CORE_UTILIZATION ?= $(or $(MRD_CORE_UTILIZATION_$(MRD_UNIT)),40)
export PLACE_DENSITY    ?= 0.60
