HOUSE_TOOLS := poppy gatesyn laypnr eqcheck

# simulator: compiles and runs in one step, exits 1 on $error or a failed assertion
SIM_DEFAULT_CMD = poppy sim -f {files} {c_files} --top {top} --seed {seed} {args}
SIM_DEFAULT_INIT = -initreg random:$(1)

# build check of one test without a run, for the mutants: {list} its file list, {top} its bench
SIM_DEFAULT_BUILD_CHECK = poppy sim --lint-only -f {list} --top {top}

# synthesis lint of one build: $(1) top, $(2) file list, $(3) parameters as name=value
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches -D BK_ASAP7_MACROS \
  $(addprefix --ours ,$(MACRO_MODELS)) --empty-blackboxes $(addprefix -G ,$(3)) -f $(2)

# synthesis of bk_cache at the slow corner with the macros
SYNTH_THREADS ?= 4
SYNTH_CMD = SYNTH_THREADS=$(SYNTH_THREADS) gatesyn tools/synth.tcl
SYNTH_SCRIPT := tools/synth.tcl

# place and route: the stock flow with laypnr standing in for openroad
LAYOUT_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v laypnr)

# equivalence of a netlist with the RTL: $(EQ_CMD) FILE_LIST SYNTH_DIR TOP WORK_DIR [NETLIST [NAME=VALUE..]]
EQ_THREADS ?= 4
EQ_CMD = EQ_THREADS=$(EQ_THREADS) tools/eqcheck.sh

# gate-level simulation: cell models without their timing, registers starting unknown
GLS_SIM_ARGS = -nospecify
