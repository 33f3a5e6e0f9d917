SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
BUILD := build
JOBS ?= $(shell nproc)
SIM ?= default
TEST_TIMEOUT ?= 900

include tools/tools.mk

# design builds
CACHE_LIST := rtl/bk_cache.f
HOME_LIST := rtl/bk_home.f
PRIMS_LIST := rtl/bk_prims.f
MACRO_MODELS := $(wildcard rtl/asap7/*.sv)
PRIM_BUILDS := bk_rst_sync bk_rr_arb,N=4 bk_fifo,DEPTH=3 bk_fifo,DEPTH=8 \
  bk_ram_sp,DEPTH=40,WIDTH=100 bk_ram_sp,DEPTH=2048,WIDTH=512 bk_ram_sp,DEPTH=256,WIDTH=256 \
  bk_ram_2p,DEPTH=16,WIDTH=64 bk_ram_2p,DEPTH=64,WIDTH=528 bk_ram_2p,DEPTH=32,WIDTH=576
COMMA := ,
top_of = $(firstword $(subst $(COMMA), ,$(1)))
params_of = $(wordlist 2,99,$(subst $(COMMA), ,$(1)))

# lint
VERILATOR_LINT := verilator -Wall --lint-only lint/verilator.vlt
SLANG_LINT := slang -q -Werror

# tests: every dv/unit/<name>/test.f, and the top-level tests of dv/tests.mk
TOP_TESTS :=
HOME_TESTS :=
include dv/tests.mk
TB_C_FILES ?= $(if $(wildcard dv/tb/c_files.txt),$(shell grep -v '^#' dv/tb/c_files.txt))

# Verilator flow, also used for coverage; each build compiles its C++ on VERILATOR_JOBS threads
VERILATOR_JOBS ?= 4
VERILATOR_ROOT := $(shell verilator --getenv VERILATOR_ROOT)
VERILATOR_COVERAGE := $(if $(COVERAGE),--coverage-line --coverage-user $(CURDIR)/dv/coverage.vlt)
VERILATOR_BUILD_CMD = verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
  --hierarchical $(CURDIR)/dv/verilator_build.vlt $(VERILATOR_COVERAGE) -j $(VERILATOR_JOBS) -Mdir {build}/obj \
  --top-module {top} -f {files} {c_files}
VERILATOR_SIM_CMD = {build}/obj/V{top} +verilator+seed+{seed} +verilator+error+limit+1000 {args}
VERILATOR_INIT = +verilator+rand+reset+2
VERILATOR_C_COMPILE := gcc -O2 -I$(VERILATOR_ROOT)/include/vltstd -c {src} -o {obj}

ifeq ($(SIM),verilator)
  SIM_BUILD_CMD = $(VERILATOR_BUILD_CMD)
  SIM_CMD = $(VERILATOR_SIM_CMD)
  SIM_INIT = $(VERILATOR_INIT)
  SIM_C_COMPILE = $(VERILATOR_C_COMPILE)
  SIM_BUILD_CHECK =
else
  SIM_BUILD_CMD =
  SIM_CMD = $(SIM_DEFAULT_CMD)
  SIM_INIT = $(SIM_DEFAULT_INIT)
  SIM_C_COMPILE =
  SIM_BUILD_CHECK = $(SIM_DEFAULT_BUILD_CHECK)
endif

# runner manifest, one row a test; TOP_ARGS adds plusargs to every top-level test, such as
# +cover_trace for dv/cover_trace.py
TAB := $(subst ,,	)
define NEWLINE


endef
test_row = $(1)$(TAB)$(2)$(TAB)$(3)$(TAB)$(4)$(TAB)$(or $($(1)_SEED),1)$(TAB)$(or \
  $($(1)_TIMEOUT),$(TEST_TIMEOUT))$(TAB)$(if $($(1)_RANDOM_INIT),$(call \
  SIM_INIT,$(or $($(1)_SEED),1))) $($(1)_ARGS)
unit_c_files = $(wildcard dv/unit/$(1)/*.c) $(if $(wildcard dv/unit/$(1)/c_files.txt),$(shell \
  grep -v '^#' dv/unit/$(1)/c_files.txt))
HOME_C_FILES := $(wildcard dv/home/model/*.c)
MANIFEST = $(foreach t,$(UNIT_TESTS),$(call test_row,$(t),tb_$(t),dv/unit/$(t)/test.f,$(call \
  unit_c_files,$(t)))$(NEWLINE))$(foreach t,$(TOP_TESTS),$(call \
  test_row,$(t),tb_top,$(or $($(t)_LIST),dv/tb/tb.f),$(TB_C_FILES)) $(TOP_ARGS)$(NEWLINE))$(foreach t,$(HOME_TESTS),$(call \
  test_row,$(t),$($(t)_TOP),$(or $($(t)_LIST),dv/home/tb.f),$(or $($(t)_C_FILES),$(HOME_C_FILES)))$(NEWLINE))

.PHONY: synth-home tools lint test elab coverage model formal synth layout pnr eqcheck eqcheck-design eqcheck-routed gls clean

tools:
	@for tool in $(HOUSE_TOOLS) verilator slang verible-verilog-format yosys sby python3 gcc g++; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool is not on PATH" >&2; exit 1; }; \
	done

lint:
	@for build in $(PRIM_BUILDS); do \
	  top=$${build%%,*}; params=$$(tr , ' ' <<< "$${build#$$top}"); \
	  echo "lint $$top$$params"; \
	  $(VERILATOR_LINT) -DBK_ASAP7_MACROS $(MACRO_MODELS) -f $(PRIMS_LIST) --top-module $$top \
	    $$(for p in $$params; do echo -G$$p; done) | { grep -v '^- ' || true; }; \
	  $(SLANG_LINT) -DBK_ASAP7_MACROS $(MACRO_MODELS) -f $(PRIMS_LIST) --top $$top \
	    $$(for p in $$params; do echo -G $$p; done); \
	done
	$(VERILATOR_LINT) -f $(CACHE_LIST) --top-module bk_cache | { grep -v '^- ' || true; }
	$(SLANG_LINT) -f $(CACHE_LIST) --top bk_cache
	$(VERILATOR_LINT) -f $(CACHE_LIST) syn/bk_cache_reduced.sv --top-module bk_cache_reduced | { grep -v '^- ' || true; }
	$(SLANG_LINT) -f $(CACHE_LIST) syn/bk_cache_reduced.sv --top bk_cache_reduced
	$(VERILATOR_LINT) -f $(HOME_LIST) --top-module bk_home | { grep -v '^- ' || true; }
	$(SLANG_LINT) -f $(HOME_LIST) --top bk_home

test:
	$(shell mkdir -p $(BUILD)/test/$(SIM))$(file >$(BUILD)/test/$(SIM)/manifest.tsv,$(MANIFEST))
	@SIM_BUILD_CMD='$(SIM_BUILD_CMD)' SIM_CMD='$(SIM_CMD)' SIM_C_COMPILE='$(SIM_C_COMPILE)' \
	  python3 dv/run_tests.py --manifest $(BUILD)/test/$(SIM)/manifest.tsv --out $(BUILD)/test/$(SIM) \
	  --jobs $(JOBS) $(if $(TESTS),--only '$(TESTS)')

# one-line faults of the mutant table, each on a copy of rtl/, for the rows of UNITS or all of them
MUTANTS_TABLE ?= dv/mutants/mutants.tsv
# the mutated design is elaborated on its own, because some testbenches are too large for slang, and
# the simulator then checks that the testbench builds, because it builds as it runs
MUTANTS_CHECK ?= slang -q --top bk_cache -f rtl/bk_cache.f && slang -q --top bk_home -f rtl/bk_home.f$(if $(SIM_BUILD_CHECK), && $(SIM_BUILD_CHECK))
UNITS ?=

.PHONY: mutants mutant-proofs
mutants:
	$(shell mkdir -p $(BUILD)/mutants)$(file >$(BUILD)/mutants/manifest.tsv,$(MANIFEST))
	@status=0; $(MAKE) --no-print-directory mutant-proofs || status=1; \
	  SIM_BUILD_CMD='$(SIM_BUILD_CMD)' SIM_CMD='$(SIM_CMD)' SIM_C_COMPILE='$(SIM_C_COMPILE)' \
	  python3 dv/mutants/run.py --table $(MUTANTS_TABLE) --manifest $(BUILD)/mutants/manifest.tsv \
	  --out $(BUILD)/mutants --proofs $(BUILD)/mutants/proofs --check '$(MUTANTS_CHECK)' --jobs $(JOBS) \
	  $(if $(UNITS),--units '$(UNITS)') || status=1; exit $$status

# equivalence proofs of the mutants that no test can tell apart, and of control mutants that must fail
mutant-proofs:
	@mkdir -p $(BUILD)/mutants/proofs
	@python3 dv/mutants/prove.py --table $(MUTANTS_TABLE) --proofs dv/mutants/proofs.tsv \
	  --out $(BUILD)/mutants/proofs --jobs $(JOBS) $(if $(UNITS),--units '$(UNITS)')

elab:
	$(foreach build,$(PRIM_BUILDS),$(call ELAB_CMD,$(call top_of,$(build)),$(PRIMS_LIST),$(call \
	  params_of,$(build)))$(NEWLINE))
	$(call ELAB_CMD,bk_cache,$(CACHE_LIST))
	$(call ELAB_CMD,bk_home,$(HOME_LIST))

# line and branch coverage of every unit and top-level test under Verilator: the unit benches build side
# by side on one thread each, then the top-level bench on JOBS threads
COVERAGE_DIR = $(BUILD)/coverage
COVERAGE_RUNS = $(COVERAGE_DIR)/test/verilator
COVERAGE_FILES = $(foreach test,$(UNIT_TESTS) $(TOP_TESTS),$(COVERAGE_RUNS)/$(test)/coverage.dat)

coverage:
	rm -rf $(COVERAGE_DIR)
	$(MAKE) test SIM=verilator COVERAGE=1 BUILD=$(COVERAGE_DIR) TESTS='$(UNIT_TESTS)' VERILATOR_JOBS=1
	$(MAKE) test SIM=verilator COVERAGE=1 BUILD=$(COVERAGE_DIR) TESTS='$(TOP_TESTS)' VERILATOR_JOBS=$(JOBS)
	@status=0; for file in $(COVERAGE_FILES); do \
	  test -s $$file || { echo "coverage: $$file is missing" >&2; status=1; }; \
	done; exit $$status
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat --write-info $(COVERAGE_DIR)/merged.info \
	  $(COVERAGE_FILES)
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat
	python3 dv/coverage_report.py --holes $(COVERAGE_DIR)/holes.txt $(COVERAGE_DIR)/merged.info \
	  $(COVERAGE_DIR)/merged.dat
	python3 dv/cover_bins.py --prefix cg_cov_ --plan doc/verification_plan.rst $(COVERAGE_DIR)/merged.dat \
	  | tee $(COVERAGE_DIR)/bins.txt

# protocol models at full size, or at the reduced size of CI with MODEL_SIZE=ci; rumur's verifier uses
# every hardware thread when MODEL_THREADS is 0
MODEL_SIZE ?= full
MODEL_THREADS ?= $(if $(filter ci,$(MODEL_SIZE)),2,0)
MODEL_TIMEOUT ?= $(if $(filter ci,$(MODEL_SIZE)),300,1800)

model:
	@case "$(MODEL_SIZE)" in full|ci) ;; *) echo "MODEL_SIZE is full or ci, not $(MODEL_SIZE)" >&2; exit 1;; esac
	@mkdir -p $(BUILD)/model
	@for model in model/*.m; do \
	  name=$$(basename $$model .m); \
	  grep -q '^  CI_SIZE: false;$$' $$model || { echo "model $$name: no CI_SIZE constant" >&2; exit 1; }; \
	  if [ "$(MODEL_SIZE)" = ci ]; then value=true; else value=false; fi; \
	  sed "s/^  CI_SIZE: false;$$/  CI_SIZE: $$value;/" $$model > $(BUILD)/model/$$name.m; \
	  rumur --threads $(MODEL_THREADS) --output $(BUILD)/model/$$name.c $(BUILD)/model/$$name.m; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  echo "model $$name, $(MODEL_SIZE) size"; \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(BUILD)/model/$$name > $(BUILD)/model/$$name.log \
	    && grep -q 'No error found' $(BUILD)/model/$$name.log \
	    || { tail -n 20 $(BUILD)/model/$$name.log; \
	         echo "model $$name, $(MODEL_SIZE) size: failed or ran past $(MODEL_TIMEOUT) s"; exit 1; }; \
	  tail -n 3 $(BUILD)/model/$$name.log; \
	  echo "model $$name, $(MODEL_SIZE) size: passed in $$(( $$(date +%s) - start )) s"; \
	done

# formal proofs, one folder each under dv/formal with a .sby file of the same name; an undecided or
# failed proof fails the target
FORMAL_PROOFS := $(notdir $(patsubst %/,%,$(sort $(dir $(wildcard dv/formal/*/*.sby)))))

formal:
	@test -n "$(FORMAL_PROOFS)" || { echo "no formal proofs found" >&2; exit 1; }
	@mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(JOBS) -I{} sh -c \
	  'cd dv/formal/{} && sby -f -d $(abspath $(BUILD))/formal/{} {}.sby > $(abspath $(BUILD))/formal/{}.log 2>&1; \
	   echo "$$? {}" > $(abspath $(BUILD))/formal/{}.status' || true
	@status=0; for proof in $(FORMAL_PROOFS); do \
	  result=$$(grep -o 'DONE (.*)' $(BUILD)/formal/$$proof.log | tail -n 1 || true); \
	  read code name < $(BUILD)/formal/$$proof.status; \
	  if [ "$$code" = 0 ] && [ "$$result" = "DONE (PASS, rc=0)" ]; then echo "PASS  $$proof"; \
	  else echo "FAIL  $$proof  $${result:-no result} (log $(BUILD)/formal/$$proof.log)"; status=1; fi; \
	done; exit $$status

# synthesis of bk_cache; the netlist of agent 1 differs only in its constant agent id and serves the
# gate-level simulation of the second instance
SYNTH_DIR := $(BUILD)/synth
SYNTH_INPUTS := $(shell grep -v '^#' $(CACHE_LIST)) syn/bk_cache.sdc $(SYNTH_SCRIPT)

synth:
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) $(CACHE_LIST) syn/bk_cache.sdc $(SYNTH_DIR)
	cat $(SYNTH_DIR)/results.rpt $(SYNTH_DIR)/macros.rpt

# synthesis of bk_home alone, with the same script and constraints
HOME_SYNTH_DIR := $(BUILD)/synth_home

synth-home:
	@mkdir -p $(HOME_SYNTH_DIR)
	$(SYNTH_CMD) $(HOME_LIST) syn/bk_cache.sdc $(HOME_SYNTH_DIR) bk_home
	cat $(HOME_SYNTH_DIR)/results.rpt $(HOME_SYNTH_DIR)/macros.rpt $(HOME_SYNTH_DIR)/units.rpt

$(SYNTH_DIR)/libraries.txt: $(SYNTH_INPUTS)
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) $(CACHE_LIST) syn/bk_cache.sdc $(SYNTH_DIR) > $(SYNTH_DIR).log 2>&1 \
	  || { tail -n 20 $(SYNTH_DIR).log; exit 1; }

$(BUILD)/synth_agent1/libraries.txt: $(SYNTH_INPUTS)
	@mkdir -p $(BUILD)/synth_agent1
	$(SYNTH_CMD) $(CACHE_LIST) syn/bk_cache.sdc $(BUILD)/synth_agent1 bk_cache AGENT_ID=1 \
	  > $(BUILD)/synth_agent1.log 2>&1 || { tail -n 20 $(BUILD)/synth_agent1.log; exit 1; }

# equivalence of the whole synthesized netlist with the RTL, the macros compared at their pins; EQ_NETLIST
# names another netlist derived from the same synthesis run
EQ_NETLIST ?= $(SYNTH_DIR)/bk_cache.v

eqcheck-design: $(SYNTH_DIR)/libraries.txt
	$(EQ_CMD) $(CACHE_LIST) $(SYNTH_DIR) bk_cache $(BUILD)/eqcheck/bk_cache $(EQ_NETLIST)

# the routed netlist of the layout against the RTL of its top, guided by the stages of the synthesis run that
# the layout started from
ROUTED_TOP ?= bk_cache_reduced
ROUTED_DIR ?= $(abspath $(BUILD))/layout/$(ROUTED_TOP)
ROUTED_NETLIST ?= $(ROUTED_DIR)/results/asap7/$(ROUTED_TOP)/$(or $(LAYOUT_VARIANT),base)/6_final.v

eqcheck-routed:
	$(EQ_CMD) $(ROUTED_DIR)/files.f $(ROUTED_DIR)/synth $(ROUTED_TOP) $(BUILD)/eqcheck/routed_$(ROUTED_TOP) \
	  $(ROUTED_NETLIST)

# the sign-off check, unit by unit because the whole netlist does not finish: each unit is synthesized alone by
# the same script and constraints at the parameters that bk_cache gives it, and proved against its RTL
EQ_UNITS := bk_rst_sync bk_port bk_tag_pipe,PIPE=0 bk_tag_pipe,PIPE=1 bk_data bk_mshr bk_host bk_evict bk_mem \
  bk_maint bk_regs

eqcheck:
	@status=0; for unit in $(EQ_UNITS); do \
	  top=$${unit%%,*}; params=$$(tr , ' ' <<< "$${unit#$$top}"); name=$$(tr ',=' '__' <<< "$$unit"); \
	  folder=$(BUILD)/eqcheck/units/$$name; mkdir -p $$folder/synth; \
	  started=$$(date +%s); \
	  if ! $(SYNTH_CMD) $(CACHE_LIST) syn/bk_cache.sdc $$folder/synth $$top $$params > $$folder/synth.log 2>&1; then \
	    echo "FAIL $$name: synthesis failed ($$folder/synth.log)"; status=1; continue; \
	  fi; \
	  echo "synthesized $$name in $$(( $$(date +%s) - started )) s"; \
	  $(EQ_CMD) $(CACHE_LIST) $$folder/synth $$top $$folder/check "" $$params || status=1; \
	done; exit $$status

# Sign-off layout, unit by unit because the whole block is far past the size that the flow takes: each unit of
# PNR_UNITS is synthesized alone at the parameters that bk_cache gives it, laid out by the stock flow from the
# one config and SDC, its routed netlist is proved against its RTL, and the report checks every figure. HEAVY
# prefixes each synthesis, layout and proof, such as a command that takes a lock.
PNR_UNITS ?= bk_regs bk_maint bk_rst_sync bk_host bk_mem bk_evict bk_mshr bk_tag_pipe,PIPE=0 bk_tag_pipe,PIPE=1 \
  bk_data bk_port
PNR_DIR = $(abspath $(BUILD))/pnr
HEAVY ?=

pnr:
	@mkdir -p $(PNR_DIR); status=0; for unit in $(PNR_UNITS); do \
	  top=$${unit%%,*}; params=$$(tr , ' ' <<< "$${unit#$$top}"); name=$$(tr ',=' '__' <<< "$$unit"); \
	  work=$(PNR_DIR)/$$name; results=$$work/results/asap7/$$top/base; \
	  rm -rf $$work; mkdir -p $$work/synth $$results; \
	  grep -v '^#' $(CACHE_LIST) > $$work/files.f; \
	  started=$$(date +%s); \
	  if ! $(HEAVY) env $(SYNTH_CMD) $$work/files.f syn/layout.sdc $$work/synth $$top $$params \
	      > $$work/synth.log 2>&1; then \
	    echo "FAIL $$name: synthesis failed ($$work/synth.log)" | tee -a $(PNR_DIR)/summary.txt; status=1; continue; \
	  fi; \
	  cp $$work/synth/$$top.v $$results/1_2_yosys.v; \
	  cp syn/layout.sdc $$results/1_2_yosys.sdc; \
	  if ! $(HEAVY) $(LAYOUT_CMD) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$$work FLOW_VARIANT=base \
	      DESIGN_NAME=$$top SYNTH_NETLIST_FILES=$$results/1_2_yosys.v NUM_CORES=$(LAYOUT_CORES) \
	      -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish > $$work/flow.log 2>&1; then \
	    echo "FAIL $$name: layout failed ($$work/flow.log)" | tee -a $(PNR_DIR)/summary.txt; status=1; continue; \
	  fi; \
	  proof=passed; \
	  $(HEAVY) env $(EQ_CMD) $$work/files.f $$work/synth $$top $$work/eqcheck $$results/6_final.v $$params \
	    > $$work/eqcheck.log 2>&1 || { proof=failed; status=1; }; \
	  tail -n 1 $$work/eqcheck.log; \
	  python3 syn/layout_report.py $$work $$top base > $$work/report.txt 2>&1 || status=1; \
	  cat $$work/report.txt; \
	  echo "$$name: proof $$proof, $$(grep -m 1 '^verdict' $$work/report.txt || echo 'verdict missing'),"\
	    "$$(( $$(date +%s) - started )) s in all" | tee -a $(PNR_DIR)/summary.txt; \
	done; exit $$status

# top-level tests on the netlists of both agents, from unknown register state, zero delay
GLS_DIR := $(BUILD)/gls
GLS_LIST := $(GLS_DIR)/gates.f
GLS_TIMEOUT ?= 1800
GLS_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_MANIFEST = $(foreach t,$(GLS_TESTS),gls_$(t)$(TAB)tb_top$(TAB)$(abspath $(GLS_LIST))$(TAB)$(TB_C_FILES)$(TAB)$(or \
  $($(t)_SEED),1)$(TAB)$(GLS_TIMEOUT)$(TAB)$(GLS_SIM_ARGS) $(or \
  $($(t)_GLS_ARGS),$($(t)_ARGS))$(NEWLINE))

gls: $(SYNTH_DIR)/libraries.txt $(BUILD)/synth_agent1/libraries.txt
	$(shell mkdir -p $(GLS_DIR))$(file >$(GLS_DIR)/manifest.tsv,$(GLS_MANIFEST))
	sed 's/^module bk_cache(/module bk_cache_agent0(/' $(SYNTH_DIR)/bk_cache.v > $(GLS_DIR)/bk_cache_agent0.v
	sed 's/^module bk_cache(/module bk_cache_agent1(/' $(BUILD)/synth_agent1/bk_cache.v > $(GLS_DIR)/bk_cache_agent1.v
	{ echo "+incdir+dv/tb"; grep -E '_pkg\.sv$$' $(CACHE_LIST); ls $(MACRO_MODELS); \
	  echo $(GLS_CELL_MODELS) | tr ' ' '\n'; echo $(abspath $(GLS_DIR))/bk_cache_agent0.v; \
	  echo $(abspath $(GLS_DIR))/bk_cache_agent1.v; echo dv/tb/gates/bk_cache.sv; \
	  grep -v -e '^-f' -e '^+incdir' dv/tb/tb.f; } > $(GLS_LIST)
	@SIM_BUILD_CMD= SIM_CMD='$(SIM_DEFAULT_CMD)' SIM_C_COMPILE= \
	  python3 dv/run_tests.py --manifest $(GLS_DIR)/manifest.tsv --out $(GLS_DIR)/test --jobs $(JOBS)

# Layout by the stock flow from the synthesized netlist of LAYOUT_TOP, which is bk_cache_reduced (bk_cache
# at reduced size) unless bk_cache is named. Each variant keeps its own flow folders and starts afresh, and -o
# keeps the flow from synthesizing again.
LAYOUT_TOP ?= bk_cache_reduced
LAYOUT_VARIANT ?= base
LAYOUT_CORES ?= 4
LAYOUT_DIR = $(abspath $(BUILD))/layout/$(LAYOUT_TOP)
LAYOUT_NETLIST = $(LAYOUT_DIR)/synth/$(LAYOUT_TOP).v
LAYOUT_RESULTS = $(LAYOUT_DIR)/results/asap7/$(LAYOUT_TOP)/$(LAYOUT_VARIANT)
LAYOUT_FLOW = $(LAYOUT_CMD) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(LAYOUT_DIR) \
  FLOW_VARIANT=$(LAYOUT_VARIANT) DESIGN_NAME=$(LAYOUT_TOP) SYNTH_NETLIST_FILES=$(LAYOUT_NETLIST) \
  NUM_CORES=$(LAYOUT_CORES) -o $(LAYOUT_RESULTS)/1_2_yosys.v -o $(LAYOUT_RESULTS)/1_2_yosys.sdc

$(LAYOUT_NETLIST): $(shell cat $(CACHE_LIST)) $(wildcard syn/$(LAYOUT_TOP).sv) syn/bk_cache.sdc tools/synth.tcl
	mkdir -p $(@D)
	{ cat $(CACHE_LIST); printf '%s\n' $(wildcard syn/$(LAYOUT_TOP).sv); } > $(LAYOUT_DIR)/files.f
	SYNTH_THREADS=$(LAYOUT_CORES) $(SYNTH_CMD) $(LAYOUT_DIR)/files.f syn/bk_cache.sdc $(@D) $(LAYOUT_TOP)

layout: $(LAYOUT_NETLIST)
	rm -rf $(foreach folder,results logs reports objects,$(LAYOUT_DIR)/$(folder)/asap7/$(LAYOUT_TOP)/$(LAYOUT_VARIANT))
	mkdir -p $(LAYOUT_RESULTS)
	cp -p $(LAYOUT_NETLIST) $(LAYOUT_RESULTS)/1_2_yosys.v
	cp -p syn/layout.sdc $(LAYOUT_RESULTS)/1_2_yosys.sdc
	$(LAYOUT_FLOW) finish
	python3 syn/layout_report.py $(LAYOUT_DIR) $(LAYOUT_TOP) $(LAYOUT_VARIANT)

clean:
	rm -rf $(BUILD)
