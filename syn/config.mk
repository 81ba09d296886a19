# WFEC_PNR selects the design: empty for the whole engine (synthesis only), a layout part (siso,
# vit_metric, vit_rest, rest_cd, rest_rl, rest_ie, a cut part with _synth for its synthesis before
# the cut), dmd for the whole demodulator and dmd_<unit> for one demodulator unit alone (for
# example dmd_acq).
WFEC_PNR ?=

export PLATFORM = ihp-sg13g2

WFEC_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

ifneq ($(filter dmd dmd_%,$(WFEC_PNR)),)
WFEC_FILELIST = $(WFEC_ROOT)/rtl/wfec_dmd.f

# The demodulator's generated tables are case statements, which yosys infers as read-only
# memories. They become logic, and the largest, the load figure of wfec_dmd_ddc_load
# (512 x 24 bits), sets the limit. Its RAMs sit behind the RAM wrappers like the engine's.
export SYNTH_MEMORY_MAX_BITS = 12288
else
WFEC_FILELIST = $(WFEC_ROOT)/rtl/wfec.f
endif

# the engine's top-level units, and the parts laid out apart: wfec_siso alone, wfec_vit as its
# metric array with the best state search (vit_metric) and the rest of the unit (vit_rest), and the
# rest of the engine in three parts, the controller with the DMA, the rate de-matcher with the LLR
# buffer, and the turbo sequencer with the interleaver and the encoders. Each merge of the top level
# goes with the unit it feeds. A part made by a cut is synthesized from its top with the units of
# WFEC_CUT_<part> black boxes, whose pins syn/cut.tcl turns into ports.
WFEC_UNITS = wfec_ctrl:u_ctrl wfec_dma:u_dma wfec_out_merge:u_out_merge \
  wfec_inject_merge:u_inject_merge wfec_ratedm:u_ratedm wfec_llr_buf:u_llr_buf \
  wfec_exec_merge:u_exec_merge wfec_arp:u_arp wfec_gen_sel:u_gen_sel wfec_siso:u_siso \
  wfec_iter:u_iter wfec_enc:u_enc wfec_vit:u_vit
WFEC_REST_PARTS = rest_cd rest_rl rest_ie
WFEC_CUT_PARTS = $(WFEC_REST_PARTS) vit_rest
WFEC_PART_rest_cd = wfec_ctrl:u_ctrl wfec_dma:u_dma wfec_out_merge:u_out_merge \
  wfec_inject_merge:u_inject_merge
WFEC_PART_rest_rl = wfec_ratedm:u_ratedm wfec_llr_buf:u_llr_buf wfec_exec_merge:u_exec_merge
WFEC_PART_rest_ie = wfec_iter:u_iter wfec_arp:u_arp wfec_gen_sel:u_gen_sel wfec_enc:u_enc
WFEC_CUT_rest_cd = $(filter-out $(WFEC_PART_rest_cd),$(WFEC_UNITS))
WFEC_CUT_rest_rl = $(filter-out $(WFEC_PART_rest_rl),$(WFEC_UNITS))
WFEC_CUT_rest_ie = $(filter-out $(WFEC_PART_rest_ie),$(WFEC_UNITS))
WFEC_CUT_vit_rest = wfec_vit_metric:u_metric
WFEC_TOP_vit_rest = wfec_vit

# reduced size of the LLR and extrinsic RAMs in the parts of the rest, still large enough for macros
WFEC_REST_KMAX = 2048

export VERILOG_FILES = $(addprefix $(WFEC_ROOT)/,$(shell grep -v -e '^ *//' -e '^ *\#' -e '^ *$$' $(WFEC_FILELIST)))
export VERILOG_DEFINES = -DWFEC_SRAM_MACROS
export SDC_FILE = $(WFEC_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

ifeq ($(WFEC_PNR),)
export DESIGN_NAME = wfec_top
export DESIGN_NICKNAME = wfec
WFEC_KEEP_INSTANCES = 1
else ifeq ($(WFEC_PNR),dmd)
export DESIGN_NAME = wfec_dmd_top
export DESIGN_NICKNAME = wfec_dmd
WFEC_KEEP_INSTANCES = 1
else ifneq ($(filter $(addsuffix _synth,$(WFEC_CUT_PARTS)),$(WFEC_PNR)),)
WFEC_PART = $(patsubst %_synth,%,$(WFEC_PNR))
export DESIGN_NAME = $(or $(WFEC_TOP_$(WFEC_PART)),wfec_top)
export DESIGN_NICKNAME = wfec_$(WFEC_PNR)
ifneq ($(filter $(WFEC_REST_PARTS),$(WFEC_PART)),)
export VERILOG_DEFINES += -DWFEC_KMAX=$(WFEC_REST_KMAX)
endif
export SYNTH_BLACKBOXES = $(foreach unit,$(WFEC_CUT_$(WFEC_PART)),$(firstword $(subst :, ,$(unit))))
export WFEC_CUT_UNITS = $(WFEC_CUT_$(WFEC_PART))
export WFEC_CUT_TOP = $(DESIGN_NAME)
else ifneq ($(filter $(WFEC_CUT_PARTS),$(WFEC_PNR)),)
export DESIGN_NAME = $(or $(WFEC_TOP_$(WFEC_PNR)),wfec_top)
export DESIGN_NICKNAME = wfec_$(WFEC_PNR)
export SYNTH_NETLIST_FILES = $(WORK_HOME)/results/$(PLATFORM)/wfec_$(WFEC_PNR)_synth/base/1_2_cut.v
# The cut brings thousands of unit pins out (8,583 for rest_cd), more than the die edge holds at
# the placer's default spacing of two tracks, so pins may sit on every track.
ifeq ($(WFEC_PNR),vit_rest)
# the two rows of macros of macro_rows.tcl cover the left of the lower and upper edges
export PLACE_PINS_ARGS = -exclude bottom:0-1330 -exclude top:0-1330
export POST_MACRO_PLACE_TCL = $(WFEC_ROOT)/syn/macro_rows.tcl
else
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
else
export DESIGN_NAME = wfec_$(WFEC_PNR)
export DESIGN_NICKNAME = wfec_$(WFEC_PNR)
endif

# Each top-level instance keeps its own module, under the name slang gives it, so that area can be
# reported per instance. Everything below an instance is flattened into it.
ifeq ($(WFEC_KEEP_INSTANCES),1)
WFEC_INSTANCES = $(shell sed -nE 's/^ *(wfec_[a-z0-9_]+) +(u_[a-z0-9_]+)( .*|)$$/\1 \2/p' $(WFEC_ROOT)/rtl/$(DESIGN_NAME).sv)
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_KEEP_MODULES = $(join $(addsuffix $$$(DESIGN_NAME).,$(filter wfec_%,$(WFEC_INSTANCES))),$(filter u_%,$(WFEC_INSTANCES)))
endif

# The repair after global routing stops wfec_siso with GRT-0183 (heap underflow during 3D maze
# routing), a fault of the installed OpenROAD's incremental router, so its global route runs
# without that repair and the final timing report shows what it costs.
ifeq ($(WFEC_PNR),siso)
export SKIP_INCREMENTAL_REPAIR = 1
endif

# which ports of a layout part lead to other parts, for the delays of constraint.sdc
ifneq ($(filter siso vit_metric vit_rest vit_rest_synth,$(WFEC_PNR)),)
export WFEC_PART_PORTS = all
else ifneq ($(filter $(WFEC_REST_PARTS) $(addsuffix _synth,$(WFEC_REST_PARTS)),$(WFEC_PNR)),)
export WFEC_PART_PORTS = cut
endif

export CORNERS = slow fast

# extra hold target of the repair on the outputs to other parts (constraint.sdc)
ifneq ($(WFEC_PART_PORTS),)
export WFEC_HOLD_GUARD = 0.5
endif

# wfec_siso skips the hold repair after global routing, which cost it 0.28 ns of hold slack, so
# its clock-tree repair keeps a larger margin
# rest_cd keeps more for an SRAM data input of the DMA's load buffer, which missed hold at the
# slow corner by 0.03 ns with 0.2 ns after routing
ifeq ($(WFEC_PNR),siso)
export HOLD_SLACK_MARGIN = 0.35
else ifeq ($(WFEC_PNR),rest_cd)
export HOLD_SLACK_MARGIN = 0.3
else
export HOLD_SLACK_MARGIN = 0.2
endif

# floorplan and power grid of the layout runs
# The platform's power ring sits 4.5 um outside the core and is 12 um wide, so the core keeps
# 20 um from the die edge.
# vit_rest is mostly macros, placed in two rows by macro_rows.tcl, with 2,378 ports on the edges
# that the rows leave free
ifeq ($(WFEC_PNR),vit_rest)
export CORE_UTILIZATION ?= 25
else
export CORE_UTILIZATION ?= 40
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 20
export PLACE_DENSITY ?= 0.60
# The SRAM macros bring every pin out along one long edge, and the macro placer stacks them, so
# the halo between two stacked macros carries their pins' nets out. With 20 um the global router
# left overflow in those channels of wfec_siso. The LLR buffer's 24 macros in rest_rl are wider.
ifneq ($(filter siso rest_rl,$(WFEC_PNR)),)
export MACRO_PLACE_HALO = 20 50
else
export MACRO_PLACE_HALO = 20 20
endif
export PDN_TCL = $(WFEC_ROOT)/syn/pdn.tcl
export TAPCELL_TCL = $(WFEC_ROOT)/syn/tapcell.tcl

# Setup repair at the floorplan times unplaced, unbuffered nets with wire load models. On
# wfec_vit that gave -118 ns and no headway in 15 minutes. The floorplan only removes synthesis
# buffers, and setup is repaired after placement, CTS and global routing.
export REMOVE_ABC_BUFFERS = 1

# SRAM macros the RAM wrappers can choose from
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = \
  RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_1P_256x8_c3_bm_bist \
  RM_IHPSG13_1P_256x16_c2_bm_bist \
  RM_IHPSG13_1P_256x32_c2_bm_bist \
  RM_IHPSG13_1P_256x48_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x8_c3_bm_bist \
  RM_IHPSG13_1P_512x16_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x8_c2_bm_bist \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_4096x8_c3_bm_bist \
  RM_IHPSG13_1P_4096x16_c3_bm_bist \
  RM_IHPSG13_2P_256x8_c2_bm_bist \
  RM_IHPSG13_2P_256x16_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_512x8_c2_bm_bist \
  RM_IHPSG13_2P_512x16_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x16_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_64x32_c2 \
  RM_IHPSG13_2P_64x22_c2

export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)

# The slang frontend black-boxes the cells of ADDITIONAL_LIBS, which keeps it from looking for macro sources.
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
