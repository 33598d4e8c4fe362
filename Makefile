SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILDS := 9 4
FLOW_HOME ?= /opt/orfs/flow
PYTHON ?= python3

DESIGN_FILES := -f rtl/gd_codec.f dv/models/fakeram7_256x256.v
CHECKER_FILES := -f dv/sva/gd_sva.f
LB_DESIGN_FILES := -f rtl/gd_lbist.f dv/models/fakeram7_256x256.v
LB_CHECKER_FILES := -f dv/sva/gd_lb_sva.f
MB_BUILDS := 4:11 2:5
MB_DESIGN_FILES := -f rtl/gd_mbist.f dv/models/fakeram7_2048x39.v
MB_CHECKER_FILES := -f dv/sva/gd_mb_sva.f
OCC_BUILDS := 4 2
OCC_DESIGN_FILES := -f rtl/gd_occ.f
OCC_CHECKER_FILES := -f dv/sva/gd_occ_sva.f
OCC_CELL_MODELS := dv/models/gd_asap7_clock_cells.v
FLOW := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/synth

.PHONY: lint elab test formal coverage mutants synth pnr crosscheck gls lbist_long mbist_seeds

# LINT
lint:
	mkdir -p build/lint
	for m in $(BUILDS); do \
	  echo "lint M=$$m"; \
	  verilator --lint-only -Wall --top-module gd_codec -GM=$$m \
	    rtl/gd_lint.vlt $(DESIGN_FILES) $(CHECKER_FILES) 2>&1 | tee build/lint/verilator_m$$m.log; \
	  slang -Werror --top gd_codec -G M=$$m \
	    $(DESIGN_FILES) $(CHECKER_FILES) 2>&1 | tee build/lint/slang_m$$m.log; \
	  echo "lint gd_lbist M=$$m"; \
	  verilator --lint-only -Wall --top-module gd_lbist -GM=$$m \
	    rtl/gd_lint.vlt $(LB_DESIGN_FILES) $(LB_CHECKER_FILES) 2>&1 | tee build/lint/lbist_verilator_m$$m.log; \
	  slang -Werror --top gd_lbist -G M=$$m \
	    $(LB_DESIGN_FILES) $(LB_CHECKER_FILES) 2>&1 | tee build/lint/lbist_slang_m$$m.log; \
	  echo "lint gd_chain_mux M=$$m"; \
	  verilator --lint-only -Wall --top-module gd_chain_mux -GM=$$m rtl/gd_lint.vlt rtl/gd_chain_mux.v \
	    2>&1 | tee build/lint/mux_verilator_m$$m.log; \
	  slang -Werror --top gd_chain_mux -G M=$$m rtl/gd_chain_mux.v 2>&1 | tee build/lint/mux_slang_m$$m.log; \
	done
	for build in $(MB_BUILDS); do \
	  n=$${build%:*}; a=$${build#*:}; \
	  echo "lint gd_mbist NMEM=$$n ADDR_W=$$a"; \
	  verilator --lint-only -Wall --top-module gd_mbist -GNMEM=$$n -GADDR_W=$$a \
	    rtl/gd_lint.vlt $(MB_DESIGN_FILES) $(MB_CHECKER_FILES) 2>&1 | tee build/lint/mbist_verilator_n$$n.log; \
	  slang -Werror --top gd_mbist -G NMEM=$$n -G ADDR_W=$$a \
	    $(MB_DESIGN_FILES) $(MB_CHECKER_FILES) 2>&1 | tee build/lint/mbist_slang_n$$n.log; \
	done
	for n in $(OCC_BUILDS); do \
	  echo "lint gd_occ NDOM=$$n"; \
	  verilator --lint-only -Wall --top-module gd_occ -GNDOM=$$n \
	    rtl/gd_lint.vlt $(OCC_DESIGN_FILES) $(OCC_CHECKER_FILES) 2>&1 | tee build/lint/occ_verilator_n$$n.log; \
	  slang -Werror --top gd_occ -G NDOM=$$n \
	    $(OCC_DESIGN_FILES) $(OCC_CHECKER_FILES) 2>&1 | tee build/lint/occ_slang_n$$n.log; \
	done
	echo "format check"
	unformatted=""; \
	for file in rtl/*.v rtl/include/*.vh; do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || unformatted="$$unformatted $$file"; \
	done; \
	if [ -n "$$unformatted" ]; then echo "not formatted by verible:$$unformatted"; exit 1; fi

# ELABORATION
# Yosys prints loop, driver and frontend findings as warnings, so the log is searched as well.
# The clock controller is read with SYNTHESIS defined, so that its clock wrappers are ASAP7 cell
# instances, and every module of the cell models is a black box.
ELAB_TOPS := gd_codec:rtl/gd_codec.f gd_lbist:rtl/gd_lbist.f

elab:
	mkdir -p build/elab
	for m in $(BUILDS); do \
	  for entry in $(ELAB_TOPS); do \
	    top=$${entry%%:*}; list=$${entry#*:}; \
	    echo "elab $$top M=$$m"; \
	    log=build/elab/$${top}_m$$m.log; \
	    if ! yosys -q -l $$log \
	      -p "read_slang --top $$top -G M=$$m --blackboxed-module fakeram7_256x256 -f $$list dv/models/fakeram7_256x256.v; hierarchy -check -top $$top; script syn/elab.ys"; then \
	      grep -E 'attribute .src|ERROR' $$log | sort -u; exit 1; \
	    fi; \
	    if grep -E -i 'warning:|logic loop|conflicting driver|no driver|latch inferred' $$log; then \
	      echo "elab $$top M=$$m: findings in $$log"; exit 1; \
	    fi; \
	  done; \
	done
	for build in $(MB_BUILDS); do \
	  n=$${build%:*}; a=$${build#*:}; \
	  echo "elab gd_mbist NMEM=$$n ADDR_W=$$a"; \
	  log=build/elab/gd_mbist_n$$n.log; \
	  if ! yosys -q -l $$log \
	    -p "read_slang --top gd_mbist -G NMEM=$$n -G ADDR_W=$$a --blackboxed-module fakeram7_2048x39 -f rtl/gd_mbist.f dv/models/fakeram7_2048x39.v; hierarchy -check -top gd_mbist; script syn/elab.ys"; then \
	    grep -E 'attribute .src|ERROR' $$log | sort -u; exit 1; \
	  fi; \
	  if grep -E -i 'warning:|logic loop|conflicting driver|no driver|latch inferred' $$log; then \
	    echo "elab gd_mbist NMEM=$$n: findings in $$log"; exit 1; \
	  fi; \
	done
	[ -f $(OCC_CELL_MODELS) ] || { echo "elab gd_occ: $(OCC_CELL_MODELS) missing"; exit 1; }
	cells=$$(sed -n -E 's/^([[:space:]]|\(\*.*\*\))*module[[:space:]]+([A-Za-z0-9_]+).*/--blackboxed-module \2/p' \
	  $(OCC_CELL_MODELS) | tr '\n' ' '); \
	if [ -z "$$cells" ]; then echo "elab gd_occ: no module in $(OCC_CELL_MODELS)"; exit 1; fi; \
	for n in $(OCC_BUILDS); do \
	  echo "elab gd_occ NDOM=$$n"; \
	  log=build/elab/gd_occ_n$$n.log; \
	  if ! yosys -q -l $$log \
	    -p "read_slang --top gd_occ -G NDOM=$$n -D SYNTHESIS $$cells $(OCC_DESIGN_FILES) $(OCC_CELL_MODELS); hierarchy -check -top gd_occ; script syn/elab.ys"; then \
	    grep -E 'attribute .src|ERROR' $$log | sort -u; exit 1; \
	  fi; \
	  if grep -E -i 'warning:|logic loop|conflicting driver|no driver|latch inferred' $$log; then \
	    echo "elab gd_occ NDOM=$$n: findings in $$log"; exit 1; \
	  fi; \
	done

# TESTS
# The suite runs on the testbenches built with line and user coverage and is
# recorded, so that the coverage target reports on it without a second run.
test:
	gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c rtl/gd_codec_regs.h
	gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c rtl/gd_lbist_regs.h
	gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c rtl/gd_mbist_regs.h
	gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c rtl/gd_occ_regs.h
	$(PYTHON) dv/run_tests.py --keep-coverage

# COVERAGE
# The whole suite runs again only when a source has changed since the recorded run.
coverage:
	$(PYTHON) dv/run_tests.py --coverage

# MUTANTS
mutants:
	bash dv/mutants/run_all.sh

# FORMAL PROOFS AT THE REDUCED SIZES
# Every task has its own work folder and status database, so the tasks run side
# by side, the longest first. A task passes only with its DONE (PASS) line.
FORMAL_TASKS := lbist_xmask:cover occ:slots occ:return occ:stopped occ:gates lbist_xmask:bmc shift_seq:progress \
  lbist:bmc diag_decoder:bmc diag_decoder:prove mbist:cover mbist:prove mb_bira:prove mb_ram:prove \
  occ:progress shift_seq:queue lbist:reach mb_bira:cover mb_ram:cover mb_collar:prove mb_collar:cover \
  occ:cover

formal:
	rm -rf build/formal
	mkdir -p build/formal
	printf '%s\n' $(FORMAL_TASKS) | xargs -P $$(nproc) -n 1 bash -c 'set -u; \
	  unit=$${0%:*}; task=$${0#*:}; folder=build/formal/$${unit}_$$task; \
	  (cd dv/formal && sby -f -d ../../$$folder gd_$$unit.sby $$task) > $$folder.log 2>&1; \
	  if [ $$? -eq 0 ]; then tail -n 1 $$folder.log; else tail -n 20 $$folder.log; fi' ; \
	passed=$$(grep -l 'DONE (PASS, rc=0)' build/formal/*.log | wc -l); \
	echo "$$passed passed, $$(($(words $(FORMAL_TASKS)) - passed)) failed"; \
	[ "$$passed" -eq $(words $(FORMAL_TASKS)) ]

# SYNTHESIS AND TIMING OF THE FULL BUILD
# A second run in its own flow variant keeps every module, only to count cells and flops per unit.
SYNTH_UNITS := FLOW_VARIANT=units SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0

synth:
	mkdir -p build/synth
	TMPDIR=/tmp $(FLOW) synth
	TMPDIR=/tmp $(FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=synth_report
	TMPDIR=/tmp $(FLOW) $(SYNTH_UNITS) synth
	TMPDIR=/tmp $(FLOW) $(SYNTH_UNITS) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=synth_units

# LAYOUT
# The codec's full build is above the 40,000 cells up to which a block is laid out whole, so the codec
# is laid out whole at M = 4 and the units whose paths widen with the chain count alone at M = 9. The
# logic BIST controller is laid out whole at M = 9, and the memory BIST whole at NMEM = 4 with
# ADDR_W = 11. A run is TOP:M, or TOP:NMEM for the memory BIST. At most two runs share the host.
PNR_RUNS := gd_codec:4 gd_lbist:9 gd_mbist:4 gd_shift_seq:9 gd_dict_store:9 gd_diag_decoder:9 \
  gd_index_dec:9 gd_bch_compactor:9
PNR_FLOW := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk
pnr_folder = build/pnr/$(if $(filter gd_mb%,$(firstword $(subst :, ,$(1)))),$(subst :,_n,$(1)),$(subst :,_m,$(1)))

pnr:
	mkdir -p build/pnr
	status=0; \
	printf '%s\n' $(PNR_RUNS) | xargs -P 2 -n 1 bash -c 'set -eu; \
	  top=$${0%:*}; size=$${0#*:}; run=$${top}_m$$size; build="GD_M=$$size"; \
	  case $$top in gd_mb*) run=$${top}_n$$size; build="GD_NMEM=$$size";; esac; \
	  log=build/pnr/$$run.log; \
	  flow="$(PNR_FLOW) WORK_HOME=$(CURDIR)/build/pnr/$$run GD_TOP=$$top $$build"; \
	  echo "layout $$run, log in $$log"; \
	  $$flow > $$log 2>&1; \
	  $$flow run RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl RUN_LOG_NAME_STEM=pnr_timing >> $$log 2>&1' \
	  || status=$$?; \
	$(PYTHON) syn/pnr_report.py $(foreach run,$(PNR_RUNS),$(call pnr_folder,$(run))); \
	exit $$status

# GALOIS CROSS-CHECK
# Not in CI. The unit run is repeated with the record dump, and its status is kept so that the
# comparison still reports when the testbench fails.
CROSSCHECK_WORKERS ?= $(shell nproc)

crosscheck:
	rm -rf build/crosscheck/vectors_m9 build/crosscheck/diag_decoder_m9.records
	mkdir -p build/crosscheck
	status=0; \
	BUILD=$(CURDIR)/build/crosscheck RECORDS=1 bash dv/unit/diag_decoder/run.sh || status=1; \
	$(PYTHON) dv/unit/diag_decoder/crosscheck.py --vectors build/crosscheck/vectors_m9 \
	  --records build/crosscheck/diag_decoder_m9.records --workers $(CROSSCHECK_WORKERS) || status=1; \
	exit $$status

# LONG CONTROLLER PHASE
# Not in CI. The phase of 2^24 patterns at M = 4, where PATTERN wraps, runs for about an hour.
lbist_long:
	bash dv/lbist/long.sh

# MEMORY BIST SEED SWEEP
# Not in CI. The memory BIST suite on ten seeds at both builds and 200 random cases, from the base
# seed MBIST_SEED, in build/mbist_seeds.
mbist_seeds:
	bash dv/mbist/seeds.sh

# GATE-LEVEL CHECK OF THE NETLISTS
# Not in CI. The codec and the logic BIST controller are synthesized at M = 4 into build/gls/flow
# and build/gls/lbist_flow, and the memory BIST at NMEM = 2, ADDR_W = 5 into build/gls/mbist_flow
# with its flop arrays left as black boxes for the testbench's storage models. Each is synthesized
# again only when a file of its list or the flow config is newer. The bound checkers and the cover
# points that read RTL internals are left out.
gls:
	FLOW_HOME=$(FLOW_HOME) PYTHON=$(PYTHON) bash dv/gls/run.sh
