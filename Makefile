BUILD_DIR ?= build
UNIT ?=
TEST ?=
TEST_TIMEOUT ?= 1200
BUILD_TIMEOUT ?= 3600
JOBS ?= $(shell nproc)
PNR_UNITS ?=
PNR_STREAMS ?= 3
VERIBLE_FLAGS = --port_declarations_indentation=indent --named_port_indentation=indent \
  --named_parameter_indentation=indent --formal_parameters_indentation=indent
SV_SOURCES = $(shell find rtl dv syn -name '*.sv' -o -name '*.svh' 2>/dev/null)

.PHONY: help lint elab test formal coverage model mutants synth pnr gate format format-check

help:
	@echo "make lint          Verilator -Wall and slang on rtl/*.f (rtl/dkt_top.f required), each module"
	@echo "                   of rtl/lib, and the RAM wrapper at each ASAP7 macro shape"
	@echo "make elab          Yosys read_slang of rtl/dkt_top.f, no latch, loop, undriven or multiple driver"
	@echo "make test          build every dv/unit/<unit>/, dv/tb/ and dv/tree/ once and run the lines of its tests file"
	@echo "                   UNIT=dv/unit/<unit>, UNIT=dv/tb or UNIT=dv/tree selects one directory, TEST=<name or glob> a test"
	@echo "make formal        SymbiYosys proofs of dv/formal/*.sby on rtl/lib, dkt_wsched, dkt_walk_issue,"
	@echo "                   dkt_ctx_epochs and the shootdown link and tracker, then the same properties"
	@echo "                   as concurrent assertions in Verilator on random stimulus"
	@echo "make coverage      line, branch and cover-point coverage of rtl/ on the runs of dv/coverage/runs,"
	@echo "                   taking the data of each run that the last make test passed on the same build"
	@echo "make model         rumur on dv/rumur/*.m, each run stopped after five minutes"
	@echo "make mutants       the enabled rows of dv/mutants/table.tsv, each on a copy of the repository"
	@echo "make synth         OpenROAD flow synthesis of dkt_top on asap7 (FLOW_HOME), slow-corner timing"
	@echo "                   of the netlist, then cells, area, macros and worst paths by unit"
	@echo "make pnr           OpenROAD flow layout of every unit at the reduced sizes (DKT_SMALL), largest"
	@echo "                   first, PNR_STREAMS=$(PNR_STREAMS) units at once with JOBS/PNR_STREAMS cores each"
	@echo "                   (PNR_UNITS selects), then cells, area, slack of both corners, DRC, unrouted"
	@echo "                   nets and wall time of each, and the wall time of the run"
	@echo "make gate          the flop models of dv/gate against the PDK's in Icarus, then dv/tb smoke at"
	@echo "                   the reduced sizes on the RTL and on the synthesized netlist (ASAP7 cell"
	@echo "                   models, flops from dv/gate), and the Icarus reset check from X"
	@echo "make format        verible-verilog-format in place, format-check only reports"
	@echo "bash .ci/run runs lint, elab, test, formal, mutants and coverage at every landing."
	@echo "model, synth, pnr and gate run for a release. synth, pnr and gate need FLOW_HOME."
	@echo "BUILD_DIR=$(BUILD_DIR) holds every output, JOBS=$(JOBS) bounds compile, test and synthesis jobs"
	@echo "TEST_TIMEOUT=$(TEST_TIMEOUT) and BUILD_TIMEOUT=$(BUILD_TIMEOUT) seconds bound each test and each build"
	@echo
	@echo "A test directory holds files.f (Verilator options and sources, paths from the repository"
	@echo "root), top module tb_<unit> (tb_top in dv/tb) and tests, one '<name> <seed> [plusargs]' a line."
	@echo "With a block.f beside it, dkt_top is built once from that list as a library that every"
	@echo "instance of the testbench shares (dv/tree), and files.f holds only the RTL packages"
	@echo "that the testbench reads."
	@echo "A test passes when it exits 0 and prints TEST PASSED and no line starting %Error, %Fatal"
	@echo "or ERROR. dv/known_issues.txt lists '<dir>/<test> <seed or *> <regex> <reason>'. A listed"
	@echo "run still fails make test on a hang or on any error line that the regex does not match."
	@echo "scripts/draw_mutants draws the mutant table once (--add N appends). A row runs in make mutants"
	@echo "once its test column holds <dir>/<test> and its enabled column reads yes."

lint:
	scripts/lint $(BUILD_DIR)

elab:
	scripts/elab $(BUILD_DIR) rtl/dkt_top.f

test:
	scripts/run_tests --build-dir $(BUILD_DIR) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) --jobs $(JOBS) \
	  $(if $(UNIT),--unit $(UNIT)) $(if $(TEST),--test '$(TEST)')

formal:
	scripts/formal $(BUILD_DIR) $(JOBS)

coverage:
	scripts/coverage --build-dir $(BUILD_DIR) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --build-timeout $(BUILD_TIMEOUT)

model:
	scripts/model $(BUILD_DIR)

mutants:
	scripts/run_mutants --build-dir $(BUILD_DIR) --timeout $(TEST_TIMEOUT) --jobs $(JOBS)

synth:
	scripts/synth $(BUILD_DIR) $(JOBS)

pnr:
	PNR_UNITS="$(PNR_UNITS)" scripts/pnr $(BUILD_DIR) $(JOBS) $(PNR_STREAMS)

gate:
	scripts/gate $(BUILD_DIR) $(JOBS)

format:
	verible-verilog-format $(VERIBLE_FLAGS) --inplace $(SV_SOURCES)

format-check:
	verible-verilog-format $(VERIBLE_FLAGS) --inplace --verify $(SV_SOURCES)
