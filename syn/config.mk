# OpenROAD flow configuration for the whole block (DESIGN=oc or bc) or one unit.
# DESIGN=oc_test is the ordinary clock top with the parameters of the
# top-level tests, for gate-level simulation.

SQ_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
DESIGN ?= oc

# designs: unit folder, top module and top-level parameters
SQ_UNIT.oc := top
SQ_UNIT.bc := top
SQ_UNIT.oc_test := top
SQ_UNIT.pcs := pcs
SQ_UNIT.mac := mac
SQ_UNIT.ptp := ptp
SQ_UNIT.tod := tod
SQ_UNIT.dmtd := dmtd
SQ_UNIT.delay := delay
SQ_UNIT.servo := servo
SQ_UNIT.regs := regs
SQ_UNIT.host_tx := host
SQ_UNIT.host_rx := host
SQ_UNIT.fault_mgr := ctrl
SQ_UNIT.port_sel := ctrl
SQ_UNIT.esmc := esmc
SQ_UNIT.tc := tc

SQ_TOP.oc := sq_ptp_top
SQ_TOP.bc := sq_ptp_top
SQ_TOP.oc_test := sq_ptp_top
SQ_TOP.pcs := sq_pcs
SQ_TOP.mac := sq_mac
SQ_TOP.ptp := sq_ptp_engine
SQ_TOP.tod := sq_tod
SQ_TOP.dmtd := sq_dmtd
SQ_TOP.delay := sq_delay_engine
SQ_TOP.servo := sq_servo
SQ_TOP.regs := sq_regs
SQ_TOP.host_tx := sq_host_tx
SQ_TOP.host_rx := sq_host_rx
SQ_TOP.fault_mgr := sq_fault_mgr
SQ_TOP.port_sel := sq_port_sel
SQ_TOP.esmc := sq_esmc
SQ_TOP.tc := sq_tc

# units are timed in their two-port form where they have one
SQ_PARAMS.oc_test := NUM_PORTS 1
SQ_PARAMS.dmtd := NUM_CH 3
SQ_PARAMS.delay := NUM_PORTS 2
SQ_PARAMS.servo := NUM_PORTS 2
SQ_PARAMS.regs := NUM_PORTS 2
SQ_PARAMS.host_tx := NUM_PORTS 2
SQ_PARAMS.host_rx := NUM_PORTS 2
SQ_PARAMS.fault_mgr := NUM_PORTS 2
SQ_PARAMS.port_sel := NUM_PORTS 2

ifeq ($(SQ_TOP.$(DESIGN)),)
  $(error unknown DESIGN '$(DESIGN)')
endif

ifeq ($(DESIGN),oc_test)
  SQ_FILELISTS := rtl/sq_ptp_test.f
else ifeq ($(SQ_UNIT.$(DESIGN)),top)
  SQ_FILELISTS := rtl/sq_ptp_$(DESIGN).f
else
  SQ_FILELISTS := rtl/common/files.f rtl/$(SQ_UNIT.$(DESIGN))/files.f
endif

# file lists hold paths from the repository root, -f, +incdir+ and -G lines
sq_expand = $(if $(1),$(foreach word,$(shell sed -e 's#//.*##' -e 's#^-f  *#-f=#' $(SQ_ROOT)/$(1)),$(if $(filter -f=%,$(word)),$(call sq_expand,$(patsubst -f=%,%,$(word))),$(word))))
SQ_ITEMS := $(foreach list,$(SQ_FILELISTS),$(if $(wildcard $(SQ_ROOT)/$(list)),$(call sq_expand,$(list)),$(error missing file list $(list))))

export DESIGN_NAME = $(SQ_TOP.$(DESIGN))
export DESIGN_NICKNAME = $(DESIGN)
export PLATFORM = ihp-sg13g2
export WORK_HOME = $(SQ_ROOT)/build/syn_$(DESIGN)

export VERILOG_FILES = $(addprefix $(SQ_ROOT)/,$(filter %.v %.sv,$(SQ_ITEMS)))
export VERILOG_INCLUDE_DIRS = $(SQ_ROOT)/rtl/common $(patsubst +incdir+%,$(SQ_ROOT)/%,$(filter +incdir+%,$(SQ_ITEMS)))
export VERILOG_DEFINES = -D SQ_SRAM_MACROS
export VERILOG_TOP_PARAMS = $(SQ_PARAMS.$(DESIGN)) $(subst =, ,$(patsubst -G%,%,$(filter -G%,$(SQ_ITEMS))))
export SDC_FILE = $(SQ_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ABC_CLOCK_PERIOD_IN_PS = 16000

# The tops keep the boundary of every unit, so the statistics give the cells
# of each unit. Slang names each module after its instance path, and a $
# must be doubled here.
SQ_PORTS.oc := 0
SQ_PORTS.oc_test := 0
SQ_PORTS.bc := 0 1
SQ_PORT_UNITS := sq_pcs:u_pcs sq_mac:u_mac sq_ptp_engine:u_engine sq_esmc:u_esmc
SQ_BLOCK_UNITS := sq_host_tx:u_host_tx sq_host_rx:u_host_rx sq_tod:u_tod \
  sq_xr_arbiter:u_xr_arbiter sq_delay_engine:u_delay sq_dmtd:u_dmtd \
  sq_servo:u_servo sq_port_sel:u_port_sel sq_fault_mgr:u_fault sq_regs:u_regs
sq_keep = $(word 1,$(subst :, ,$(1)))$$sq_ptp_top.$(2)$(word 2,$(subst :, ,$(1)))

SQ_TWO_PORT_UNITS.bc := sq_tc:g_tc.u_tc

ifeq ($(SQ_UNIT.$(DESIGN)),top)
  export SYNTH_HIERARCHICAL = 1
  export SYNTH_KEEP_MODULES = \
    $(foreach port,$(SQ_PORTS.$(DESIGN)),$(foreach unit,$(SQ_PORT_UNITS),$(call sq_keep,$(unit),g_port[$(port)].u_port.))) \
    $(foreach unit,$(SQ_BLOCK_UNITS) $(SQ_TWO_PORT_UNITS.$(DESIGN)),$(call sq_keep,$(unit),))
  export SYNTH_MINIMUM_KEEP_SIZE = 1000
endif

# two-port SRAMs behind sq_ram_2p
SQ_SRAM := RM_IHPSG13_2P_1024x32_c2_bm_bist RM_IHPSG13_2P_1024x16_c2_bm_bist
SQ_SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export ADDITIONAL_LEFS += $(foreach m,$(SQ_SRAM),$(SQ_SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS += $(foreach m,$(SQ_SRAM),$(SQ_SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_LIBS += $(foreach m,$(SQ_SRAM),$(SQ_SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_TYP_LIBS += $(foreach m,$(SQ_SRAM),$(SQ_SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(SQ_SRAM),$(SQ_SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(SQ_SRAM),$(SQ_SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# timing corners and layout
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export PLACE_DENSITY = 0.60

# The platform's wire RC puts Metal2 and Metal3 at 2.5 and 1.5 ohm/um and a
# via at 2 ohm, where OpenRCX extracts 0.44 ohm/um and 20 ohm. Clock tree
# synthesis and hold repair then see long clock nets up to 0.42 ns later than
# the routed design has them, so we give the flow RC fitted to OpenRCX.
export LAYER_PARASITICS_FILE = $(SQ_ROOT)/syn/layer_rc.tcl

# The power ring needs 20 um between core and die.
export CORE_MARGIN = 20

# Routing tracks follow the pitches of the tech LEF, so that every cell pin
# sits on the same track phase. The floorplan puts the core origin on the
# site and row grid (20.16, 22.68), which is also on these tracks.
export MAKE_TRACKS = $(SQ_ROOT)/syn/make_tracks.tcl

# Congestion of the large units. With the platform's global routing layer
# adjustment (0.05) the global router finds no overflow, yet detailed routing
# of ptp, regs, fault_mgr, port_sel and delay started its second pass with
# 5,000 to 10,000 violations. A uniform adjustment of 0.25 and a density of
# 0.50 did not change that: ptp still ended the first pass with 9,514, three
# quarters of them shorts and spacing on Metal2, while the global routes put
# 97 % of the wire on Metal2 and Metal3 and left Metal4 and Metal5 nearly
# empty. For these units syn/fastroute.tcl holds back Metal2 and Metal3 so
# that long wires move up, and placement spreads the cells close to the
# core utilization, so that fewer pins compete for each Metal2 track. The
# transparent clock unit, of the same size and with as many wide buses, gets
# these settings from its first layout on.
SQ_CONGESTED := ptp regs fault_mgr port_sel delay tc
ifneq ($(filter $(DESIGN),$(SQ_CONGESTED)),)
  export FASTROUTE_TCL = $(SQ_ROOT)/syn/fastroute.tcl
  export PLACE_DENSITY = 0.40
  SQ_UTILIZATION.default := 30
endif
SQ_DENSITY.regs := 0.30

# The register file has 5,472 ports. At two tracks per pin they need a die
# perimeter of 5,253 um, which 27 % utilization no longer gives.
SQ_UTILIZATION.regs := 22
ifneq ($(SQ_DENSITY.$(DESIGN)),)
  export PLACE_DENSITY = $(SQ_DENSITY.$(DESIGN))
endif

# The ESMC unit drives about 300 output ports from 3,600 cells. With the
# output hold guard of pnr.sh, hold repair at clock tree synthesis reached
# its cap of buffers (a fifth of the instances) before every port met it, and
# the flow stopped. This unit is therefore laid out against the output hold
# of the SDC alone, which is what the sign-off checks.
ifeq ($(DESIGN),esmc)
  export SQ_OUTPUT_HOLD_GUARD = 0.0
endif

# Designs with SRAM macros get a fixed floorplan and the macro straps of
# syn/pdn.tcl. In the host units two macros of 685 x 385 um sit above each
# other.
SQ_MACRO_DESIGNS := oc bc host_tx host_rx tc
ifneq ($(filter $(DESIGN),$(SQ_MACRO_DESIGNS)),)
  export PDN_TCL = $(SQ_ROOT)/syn/pdn.tcl
endif
ifneq ($(filter $(DESIGN),host_tx host_rx),)
  export DIE_AREA = 0 0 1100 1000
  export CORE_AREA = 20 20 1080 980
else ifeq ($(DESIGN),tc)
  # two macros of 403 x 385 um and about 370,000 um2 of cells, which leaves
  # the cells 29 % of the core beside the macros
  export DIE_AREA = 0 0 1300 1300
  export CORE_AREA = 20 20 1280 1280
else
  export CORE_UTILIZATION = $(or $(SQ_UTILIZATION.$(DESIGN)),$(SQ_UTILIZATION.default),35)
endif
