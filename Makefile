BUILD ?= build
FILELIST ?= rtl/wfec.f
TOP ?= wfec_top
DMD_FILELIST = rtl/wfec_dmd.f
DMD_TOP = wfec_dmd_top
PYTHON ?= python3
JOBS ?= 2
NUM_CORES ?= $(shell nproc)

# every dv/unit/<unit>/run.sh runs, and these must be there
UNIT_TBS := arp siso vit

MUTANT_UNITS ?= $(shell awk '!/^\#/ { print $$1 }' dv/mutants/units.tsv)
MUTANT_TIMEOUT ?= 900

# keep yosys and abc temporaries on a short path
export TMPDIR ?= /tmp

SRAM_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SYN_WORK = $(abspath $(BUILD))/syn
SYN_RESULTS = $(SYN_WORK)/results/ihp-sg13g2/wfec/base
SYN_REPORTS = $(SYN_WORK)/reports/ihp-sg13g2/wfec/base

.PHONY: all lint elab test formal formal-long mutants mutants-draw ram-map synth synth-dmd pnr pnr-part pnr-report gls model-test accuracy accuracy-dmd coverage clean

all: lint elab test

# the engine and the demodulator are separate builds
lint:
	verilator --lint-only -Wall $(wildcard rtl/lint/*.vlt) -f $(FILELIST) --top-module $(TOP)
	slang -q -Wextra -Werror -f rtl/lint/slang.f -f $(FILELIST) --top $(TOP)
	verilator --lint-only -Wall $(wildcard rtl/lint/*.vlt) -f $(DMD_FILELIST) --top-module $(DMD_TOP)
	slang -q -Wextra -Werror -f rtl/lint/slang.f -f $(DMD_FILELIST) --top $(DMD_TOP)
	$(PYTHON) scripts/gen_dmd_tables.py --check

# read_slang ties an undriven net to x, so a whole or partial x assignment marks one
elab:
	mkdir -p $(BUILD)/elab
	@for design in "$(FILELIST) $(TOP)" "$(DMD_FILELIST) $(DMD_TOP)"; do \
	  set -- $$design; \
	  FILELIST=$$1 TOP=$$2 NETLIST=$(BUILD)/elab/$$2.v \
	    yosys -q -l $(BUILD)/elab/$$2.log -c scripts/elab.tcl || exit 1; \
	  ! grep -n '^Warning' $(BUILD)/elab/$$2.log || { echo "elab: yosys warnings above"; exit 1; }; \
	  ! grep -nE "^ *assign [^=]+ = (\{ *|\{.*, *)?[0-9]+'[bh]x+( *[,}].*)?;" $(BUILD)/elab/$$2.v \
	    || { echo "elab: undriven nets above in $$2"; exit 1; }; \
	  echo "elab: $$2 has no latch, loop, undriven or multiply driven net"; \
	done

# model tests, both top-level suites and the unit testbenches run side by side
test:
	@mkdir -p $(BUILD); failed=""; passes=0; fails=0; \
	{ $(PYTHON) -m pytest -q dv/model/tests > $(BUILD)/model_tests.log 2>&1; \
	  echo $$? > $(BUILD)/model_tests.status; } & \
	{ $(PYTHON) dv/run_tests.py -j $(JOBS) > $(BUILD)/run_tests.log 2>&1; \
	  echo $$? > $(BUILD)/run_tests.status; } & \
	{ $(PYTHON) dv/run_dmd_tests.py -j $(JOBS) > $(BUILD)/run_dmd_tests.log 2>&1; \
	  echo $$? > $(BUILD)/run_dmd_tests.status; } & \
	for unit in $(UNIT_TBS); do \
	  [ -f dv/unit/$$unit/run.sh ] || { echo "dv/unit/$$unit/run.sh is missing"; failed="$$failed $$unit"; fails=$$((fails + 1)); }; \
	done; \
	for script in dv/unit/*/run.sh; do \
	  [ -f $$script ] || continue; \
	  log=$(BUILD)/unit_$$(basename $$(dirname $$script)); rm -f $$log.status; \
	  { bash $$script > $$log.log 2>&1; echo $$? > $$log.status; } & \
	done; \
	wait; \
	cat $(BUILD)/model_tests.log; \
	counts=$$(tail -n 1 $(BUILD)/model_tests.log | awk '{ for (i = 2; i <= NF; i++) { \
	  if ($$i ~ /^passed/) p += $$(i - 1); if ($$i ~ /^(failed|error)/) f += $$(i - 1) } } \
	  END { print p + 0, f + 0 }'); \
	passes=$$((passes + $${counts% *})); fails=$$((fails + $${counts#* })); \
	if [ "$$(cat $(BUILD)/model_tests.status)" != 0 ]; then \
	  failed="$$failed model"; [ $${counts#* } -gt 0 ] || fails=$$((fails + 1)); \
	fi; \
	cat $(BUILD)/run_tests.log; \
	counts=$$(tail -n 1 $(BUILD)/run_tests.log | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1 \2/p'); \
	[ -n "$$counts" ] || counts="0 1"; \
	passes=$$((passes + $${counts% *})); fails=$$((fails + $${counts#* })); \
	if [ "$$(cat $(BUILD)/run_tests.status)" != 0 ]; then \
	  failed="$$failed run_tests"; [ $${counts#* } -gt 0 ] || fails=$$((fails + 1)); \
	fi; \
	cat $(BUILD)/run_dmd_tests.log; \
	counts=$$(tail -n 1 $(BUILD)/run_dmd_tests.log | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1 \2/p'); \
	[ -n "$$counts" ] || counts="0 1"; \
	passes=$$((passes + $${counts% *})); fails=$$((fails + $${counts#* })); \
	if [ "$$(cat $(BUILD)/run_dmd_tests.status)" != 0 ]; then \
	  failed="$$failed run_dmd_tests"; [ $${counts#* } -gt 0 ] || fails=$$((fails + 1)); \
	fi; \
	for script in dv/unit/*/run.sh; do \
	  [ -f $$script ] || continue; \
	  log=$(BUILD)/unit_$$(basename $$(dirname $$script)); \
	  echo "unit testbench: $$script"; cat $$log.log; \
	  if [ "$$(cat $$log.status 2>/dev/null)" = 0 ]; then passes=$$((passes + 1)); \
	  else failed="$$failed $$script"; fails=$$((fails + 1)); fi; \
	done; \
	[ -z "$$failed" ] || echo "test failed:$$failed"; \
	echo "test: $$passes passed, $$fails failed"; \
	[ -z "$$failed" ]

# make formal runs the default tasks of every .sby file, make formal-long those tagged long
FORMAL_SET ?= default
FORMAL_FILES ?= $(wildcard formal/*/*.sby)
FORMAL_OUT = $(BUILD)/formal$(if $(filter long,$(FORMAL_SET)),_long)

formal:
	@files="$(FORMAL_FILES)"; \
	[ -n "$$files" ] || { echo "formal: no formal/*/*.sby"; exit 1; }; \
	mkdir -p $(FORMAL_OUT); rm -f $(FORMAL_OUT)/*.status; names=""; skipped=""; \
	for sby in $$files; do \
	  name=$$(basename $$sby .sby); \
	  long=$$(awk '/^\[/ { listed = $$0 == "[tasks]"; next } \
	    listed { for (i = 2; i <= NF; i++) if ($$i == "long") printf " %s ", $$1 }' $$sby); \
	  if [ $(FORMAL_SET) = long ]; then tasks=$$(echo $$long); \
	  else tasks=$$(for task in $$(sby --dumpdefaults $$sby); do \
	    case "$$long" in *" $$task "*) ;; *) echo $$task;; esac; done); fi; \
	  tasks=$$(echo $$tasks); \
	  for task in $$(sby --dumptasks $$sby); do \
	    case " "$$tasks" $$long" in *" $$task "*) ;; *) skipped="$$skipped $$name:$$task";; esac; \
	  done; \
	  [ $(FORMAL_SET) != long ] || [ -n "$$tasks" ] || continue; \
	  names="$$names $$name"; count=$$(echo $$tasks | wc -w); [ $$count -gt 0 ] || count=1; \
	  ( if (cd $$(dirname $$sby) && sby -f -j $(JOBS) --prefix $(abspath $(FORMAL_OUT))/$$name \
	         $$(basename $$sby) $$tasks) > $(FORMAL_OUT)/$$name.log 2>&1 \
	       && [ $$(grep -c 'DONE (PASS' $(FORMAL_OUT)/$$name.log) -eq $$count ] \
	       && ! grep 'DONE (' $(FORMAL_OUT)/$$name.log | grep -qv 'DONE (PASS'; then \
	      echo PASS > $(FORMAL_OUT)/$$name.status; \
	    fi ) & \
	done; \
	wait; failed=""; \
	[ -n "$$names" ] || { echo "formal: no task tagged $(FORMAL_SET)"; exit 1; }; \
	for name in $$names; do \
	  if [ "$$(cat $(FORMAL_OUT)/$$name.status 2>/dev/null)" = PASS ]; then \
	    echo "$$name: PASS"; \
	  else \
	    echo "$$name: not PASS, see $(FORMAL_OUT)/$$name.log"; failed="$$failed $$name"; \
	  fi; \
	done; \
	[ $(FORMAL_SET) = long ] || [ -z "$$skipped" ] || echo "formal: in neither make formal nor make formal-long:$$skipped"; \
	[ -z "$$failed" ] || { echo "formal failed:$$failed"; exit 1; }

# the proofs too long for CI
formal-long:
	@$(MAKE) --no-print-directory formal FORMAL_SET=long

coverage:
	$(PYTHON) scripts/coverage.py --build $(BUILD)/cov --jobs $(JOBS)

# mutants share the cores, two compile jobs each
mutants:
	$(PYTHON) dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) \
	  --build-jobs 2 --timeout $(MUTANT_TIMEOUT) $(MUTANT_UNITS)

# MUTANT_SKIP leaves RTL files out of a draw, for example ones being rewritten
mutants-draw:
	$(PYTHON) dv/mutants/mutants.py draw $(if $(MUTANT_SKIP),--skip $(MUTANT_SKIP))

# the wrappers against their own model, with flop arrays and with the PDK's SRAM models
# The 64x22 model defines FUNCTIONAL itself and sets a timescale, so both are given on the command line.
ram-map:
	@mkdir -p $(BUILD)/ram_map
	@for body in flops macros; do \
	  defines="+define+FUNCTIONAL"; [ $$body = macros ] && defines="$$defines +define+WFEC_SRAM_MACROS"; \
	  verilator --binary --timing --assert -Wall -Wno-DEFOVERRIDE --timescale 1ns/1ps -j $(JOBS) $$defines $(wildcard rtl/lint/*.vlt) \
	    -Mdir $(BUILD)/ram_map/$$body --top-module wfec_ram_map_tb -o sim \
	    -y $(SRAM_VERILOG) +libext+.v \
	    $(SRAM_VERILOG)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	    $(SRAM_VERILOG)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
	    $(SRAM_VERILOG)/RM_IHPSG13_2P_core_behavioral_ideal.v \
	    rtl/wfec_ram_tile.sv rtl/wfec_ram_sp.sv rtl/wfec_ram_2p.sv rtl/wfec_fifo_ram.sv \
	    syn/ram_map/wfec_ram_map_check.sv syn/ram_map/wfec_ram_map_fifo.sv \
	    syn/ram_map/wfec_ram_map_tb.sv \
	    > $(BUILD)/ram_map/$$body.log 2>&1 || { cat $(BUILD)/ram_map/$$body.log; exit 1; }; \
	  $(BUILD)/ram_map/$$body/sim > $(BUILD)/ram_map/$$body.run 2>&1; status=$$?; \
	  grep -v '^- ' $(BUILD)/ram_map/$$body.run; \
	  [ $$status -eq 0 ] || exit 1; \
	done

ORFS = cd $(SYN_WORK) && MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) NUM_CORES=$(NUM_CORES)
SYN_LOGS = $(SYN_WORK)/logs/ihp-sg13g2/wfec/base

# whole engine: synthesis, then global placement with the flow's design repair, timed twice
synth: ram-map
	mkdir -p $(SYN_WORK)
	$(ORFS) $(SYN_RESULTS)/1_synth.odb
	export WFEC_STA_STAGE=synth && $(ORFS) run RUN_SCRIPT=$(abspath syn/sta.tcl) \
	  RUN_LOG_NAME_STEM=sta_synth > /dev/null
	$(ORFS) $(SYN_RESULTS)/3_4_place_resized.odb
	export WFEC_STA_STAGE=place && $(ORFS) run RUN_SCRIPT=$(abspath syn/sta.tcl) \
	  RUN_LOG_NAME_STEM=sta_place > /dev/null
	$(PYTHON) scripts/synth_report.py $(SYN_REPORTS)/synth_stat.txt \
	  $(SYN_LOGS)/sta_synth.log $(SYN_LOGS)/sta_place.log

# the demodulator, the same steps: the whole block, or one unit alone with DMD_UNIT=acq and so on
DMD_UNIT ?=
DMD_DESIGN = wfec_dmd$(if $(DMD_UNIT),_$(DMD_UNIT))
ORFS_DMD = $(ORFS) WFEC_PNR=$(patsubst wfec_%,%,$(DMD_DESIGN))
DMD_RESULTS = $(SYN_WORK)/results/ihp-sg13g2/$(DMD_DESIGN)/base
DMD_REPORTS = $(SYN_WORK)/reports/ihp-sg13g2/$(DMD_DESIGN)/base
DMD_LOGS = $(SYN_WORK)/logs/ihp-sg13g2/$(DMD_DESIGN)/base

# DMD_STOP=synth ends the run after the synthesized netlist's timing, for a design too large to
# place in the time at hand; the report then says that placement was not run
DMD_STOP ?=

synth-dmd: ram-map
	mkdir -p $(SYN_WORK)
	$(ORFS_DMD) $(DMD_RESULTS)/1_synth.odb
	export WFEC_STA_STAGE=synth && $(ORFS_DMD) run RUN_SCRIPT=$(abspath syn/sta.tcl) \
	  RUN_LOG_NAME_STEM=sta_synth > /dev/null
ifneq ($(DMD_STOP),synth)
	$(ORFS_DMD) $(DMD_RESULTS)/3_4_place_resized.odb
	export WFEC_STA_STAGE=place && $(ORFS_DMD) run RUN_SCRIPT=$(abspath syn/sta.tcl) \
	  RUN_LOG_NAME_STEM=sta_place > /dev/null
	$(PYTHON) scripts/synth_report.py --target synth-dmd $(DMD_REPORTS)/synth_stat.txt \
	  $(DMD_LOGS)/sta_synth.log $(DMD_LOGS)/sta_place.log
else
	$(PYTHON) scripts/synth_report.py --target synth-dmd $(DMD_REPORTS)/synth_stat.txt \
	  $(DMD_LOGS)/sta_synth.log
endif

# layout runs of the parts of syn/config.mk: wfec_siso alone, wfec_vit in two parts, and the rest
# of the engine in three parts at a reduced KMAX, PNR_JOBS parts at a time with PNR_CORES threads
# each. pnr_report.py then judges every part, and fails on a part whose run stopped.
PNR_PARTS = siso vit_metric vit_rest rest_cd rest_rl rest_ie
PNR_UNITS ?= $(PNR_PARTS)
PNR_JOBS ?= 3
PNR_CORES ?= 3
ORFS_PNR = cd $(SYN_WORK) && MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) NUM_CORES=$(PNR_CORES)
PART_SYNTH = $(SYN_WORK)/results/ihp-sg13g2/wfec_$(PNR_PART)_synth/base
PART_LOG = $(SYN_WORK)/pnr_$(PNR_PART).log
PART_LOGS = $(SYN_WORK)/logs/ihp-sg13g2/wfec_$(PNR_PART)/base

pnr:
	mkdir -p $(SYN_WORK)
	@printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I @ $(MAKE) --no-print-directory pnr-part \
	  PNR_PART=@ || true
	$(PYTHON) scripts/pnr_report.py --work $(SYN_WORK) $(addprefix wfec_,$(PNR_UNITS))

# one part; a cut part is synthesized and cut first. The figures of an earlier run are removed
# so that a run that stops leaves none behind.
pnr-part:
	@echo "pnr: wfec_$(PNR_PART), log $(PART_LOG)"
	@rm -f $(PART_LOGS)/pnr_sta.log
	@: > $(PART_LOG)
ifneq ($(filter rest_% vit_rest,$(PNR_PART)),)
	@$(ORFS_PNR) WFEC_PNR=$(PNR_PART)_synth $(PART_SYNTH)/1_2_yosys.v >> $(PART_LOG) 2>&1
	@$(ORFS_PNR) WFEC_PNR=$(PNR_PART)_synth run-yosys RUN_YOSYS_ARGS="-c $(abspath syn/cut.tcl)" \
	  WFEC_CUT_IN=$(PART_SYNTH)/1_2_yosys.v WFEC_CUT_OUT=$(PART_SYNTH)/1_2_cut.v >> $(PART_LOG) 2>&1
endif
	@$(ORFS_PNR) WFEC_PNR=$(PNR_PART) $(SYN_WORK)/results/ihp-sg13g2/wfec_$(PNR_PART)/base/2_1_floorplan.odb \
	  >> $(PART_LOG) 2>&1
	@$(ORFS_PNR) WFEC_PNR=$(PNR_PART) run RUN_SCRIPT=$(abspath syn/pnr_cells.tcl) \
	  RUN_LOG_NAME_STEM=pnr_cells > /dev/null 2>&1
	@grep '^cells after floorplan' $(PART_LOGS)/pnr_cells.log | sed 's/^/wfec_$(PNR_PART): /'
	@$(ORFS_PNR) WFEC_PNR=$(PNR_PART) >> $(PART_LOG) 2>&1
	@$(ORFS_PNR) WFEC_PNR=$(PNR_PART) run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) \
	  RUN_LOG_NAME_STEM=pnr_sta > /dev/null 2>&1

# figures of layout runs that finished earlier or in the background
pnr-report:
	$(PYTHON) scripts/pnr_report.py --work $(SYN_WORK) $(addprefix wfec_,$(PNR_UNITS))

# gate-level check of the whole engine's synthesized netlist (outside CI): two top-level tests in
# Verilator on the netlist flattened into Liberty functions, then the reset from x in Icarus on the
# PDK cell models. GLS_KMAX names the KMAX of a reduced netlist. GLS_PART names a layout part of
# syn/config.mk instead, whose netlist (by default its routed one) takes the place of its RTL in
# the top-level tests, every other unit staying RTL, and whose reset is checked alone. GLS_TESTS
# overrides that part's tests.
STDCELL_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SRAM_LIBS = $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/*_typ_1p20V_25C.lib)
GLS_PART ?=
GLS_TESTS ?=
GLS_NETLIST ?= $(if $(GLS_PART),$(SYN_WORK)/results/ihp-sg13g2/wfec_$(GLS_PART)/base/6_final.v,$(SYN_RESULTS)/1_2_yosys.v)
GLS_KMAX ?=
GLS_DEFINES = FUNCTIONAL $(if $(GLS_KMAX),WFEC_KMAX=$(GLS_KMAX))
GLS_WORK = $(abspath $(BUILD))/gls

gls:
ifneq ($(GLS_PART),)
	$(PYTHON) syn/gls/part.py --part $(GLS_PART) --netlist $(GLS_NETLIST) \
	  --work $(GLS_WORK)/$(GLS_PART) --jobs $(JOBS) $(if $(GLS_KMAX),--kmax $(GLS_KMAX)) $(GLS_TESTS)
else
	@[ -f $(GLS_NETLIST) ] || { echo "gls: $(GLS_NETLIST) is missing, run make synth first"; exit 1; }
	mkdir -p $(GLS_WORK)
	WFEC_GLS_NETLIST=$(GLS_NETLIST) WFEC_GLS_OUT=$(GLS_WORK)/wfec_top_gates.v \
	  WFEC_GLS_STDCELL_LIB=$(STDCELL_DIR)/lib/sg13g2_stdcell_typ_1p20V_25C.lib \
	  WFEC_GLS_SRAM_LIBS="$(SRAM_LIBS)" \
	  yosys -q -l $(GLS_WORK)/netlist.log -c syn/gls/netlist.tcl
	$(PYTHON) syn/gls/run.py --netlist $(GLS_WORK)/wfec_top_gates.v --build $(GLS_WORK)/tb \
	  --jobs $(JOBS) $(addprefix --define ,$(filter-out FUNCTIONAL,$(GLS_DEFINES))) tc_k40 cc_k40
	iverilog -g2012 -gno-specify $(addprefix -D,$(GLS_DEFINES)) -s wfec_gls_reset_tb \
	  -o $(GLS_WORK)/reset.vvp -y $(SRAM_VERILOG) -Y .v \
	  $(STDCELL_DIR)/verilog/sg13g2_udp.v $(STDCELL_DIR)/verilog/sg13g2_stdcell.v \
	  $(SRAM_VERILOG)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	  $(SRAM_VERILOG)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
	  $(SRAM_VERILOG)/RM_IHPSG13_2P_core_behavioral_ideal.v \
	  rtl/wfec_pkg.sv $(GLS_NETLIST) syn/gls/wfec_gls_reset_tb.sv
	vvp -n $(GLS_WORK)/reset.vvp > $(GLS_WORK)/reset.log 2>&1; \
	  grep -E '^(RESULT|ERROR)' $(GLS_WORK)/reset.log | head -20; \
	  grep -q '^RESULT PASS' $(GLS_WORK)/reset.log
endif

model-test:
	$(PYTHON) -m pytest -q dv/model/tests

accuracy:
	$(PYTHON) dv/model/accuracy_turbo.py
	$(PYTHON) dv/model/accuracy_viterbi.py

# DMD_FIGURE=spacing runs the carrier slips at wider pilot spacings instead of the targets
DMD_FIGURE ?= all
DMD_JOBS ?= 4
accuracy-dmd:
	$(PYTHON) dv/model/accuracy_dmd.py $(DMD_FIGURE) --jobs $(DMD_JOBS)

clean:
	rm -rf $(BUILD)
