# ============================================================================
# Makefile
# Lint, test, structural check and synthesis targets
# ============================================================================

SHELL      := /bin/bash
BUILD      := build
LOG        := $(BUILD)/log
MODEL_C    := dv/model/bqt_model.c dv/model/bqt_shares.c
MODEL_CLS_C := dv/cls/model/bqt_cls_model.c
PYTHON     ?= python3

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gate.mk
include mk/verif.mk

.DEFAULT_GOAL := all

# Unit tests: name, file list, top module, seed and parameters
UNIT_calloc       := dv/unit/calloc/files.f tb 1
UNIT_calloc_small := dv/unit/calloc/files.f tb 2 -GSMALL=1
UNIT_ram          := dv/unit/calloc/ram_files.f tb_ram 1
UNIT_qm           := dv/unit/qm/files.f tb 1
UNIT_qm_full      := dv/unit/qm/files.f tb 2 -GFULL=1
UNIT_shp          := dv/unit/shp/files.f tb 1
UNIT_sched_port   := dv/unit/sched/files.f tb 1
UNIT_sched_site   := dv/unit/sched/site_files.f tb_site 1
UNIT_sched_site_2 := dv/unit/sched/site_files.f tb_site 2
UNIT_sched_elig   := dv/unit/sched/elig_files.f tb_elig 1
UNIT_sched_elig_2 := dv/unit/sched/elig_files.f tb_elig 2
UNIT_cls_parse    := dv/cls/unit/parse/files.f bqt_cls_parse_tb 1 -GHEADERS=50000
UNIT_cls_parse_frames := dv/cls/unit/parse/files.f bqt_cls_parse_tb 2 -GHEADERS=2000 -GLIBRARY=1
UNIT_cls_police   := dv/cls/unit/police/files.f bqt_cls_police_tb 1
UNIT_cls_police_2 := dv/cls/unit/police/files.f bqt_cls_police_tb 3
UNIT_cls_police_full := dv/cls/unit/police/files.f bqt_cls_police_tb 2 -GFULL=1 -GFRAMES=10000

# Top-level tests: name, test, seed and plusargs
TOP_smoke_1       := smoke 1
TOP_smoke_2       := smoke 2
TOP_errors_1      := errors 1
TOP_admission_1   := admission 1
TOP_express_1     := express 1
TOP_random_1      := random_traffic 1
TOP_random_2      := random_traffic 2
TOP_resets_1      := resets 1
TOP_pause_queued_1 := pause_queued 1
TOP_release_burst_1 := release_burst 1
TOP_sync_credit_1 := sync_credit 1
TOP_sync_jumbo_1  := sync_jumbo 1
TOP_express_cap_1 := express_cap 1
TOP_credits_1     := credits 1
TOP_express_full_1 := express_full 1
TOP_stats_1       := stats 1
TOP_cut_rule_1    := cut_rule 1
TOP_disable_1     := disable_mid_frame 1
TOP_vmiss_1       := vmiss 1
TOP_line_rate_1   := line_rate 1 +LR_SIZES=64 +LR_MIXES=quad +LR_WINDOW=50000 +LR_SETTLE=10000
TOP_line_rate_2   := line_rate 2 +LR_SIZES=65 +LR_MIXES=mix16 +LR_WINDOW=100000 +LR_SETTLE=15000
TOP_shaping_1     := shaping 1 +SHAPE_SPAN=72000 +SHAPE_SETTLE=15000
TOP_lossless_1    := lossless 1 +LOSSLESS_CYCLES=25000
TOP_pause_1       := pause 1 +PAUSE_CYCLES=8000 +PAUSE_SHARE_CYCLES=72000
TOP_reset_domains_1 := reset_domains 1
TOP_topology_1    := topology 1 +TOPOLOGY_CYCLES=6000
TOP_table_edges_1 := table_edges 1
TOP_sched_work_1  := sched_work 1
TOP_line_rate_3   := line_rate 3 +LR_SIZES=alternate,9216 +LR_MIXES=quad +LR_WINDOW=40000 +LR_SETTLE=10000
TOP_line_rate_4   := line_rate 4 +LR_SIZES=64 +LR_MIXES=mix16 +LR_WINDOW=100000 +LR_SETTLE=10000
TOP_line_rate_5   := line_rate 5 +LR_SIZES=alternate +LR_MIXES=mix16 +LR_WINDOW=100000 +LR_SETTLE=10000
TOP_pause_toggle_1 := pause_toggle 1 +TOGGLE_FIRST=0 +TOGGLE_LAST=39
TOP_express_disabled_1 := express_disabled 1
TOP_line_rate_6   := line_rate 2 +LR_SIZES=64 +LR_MIXES=quad +LR_WINDOW=50000 +LR_SETTLE=10000
TOP_dwrr_overdraft_1 := dwrr_overdraft 1
TOP_config_race_1 := config_race 1
TOP_quantum_race_1 := quantum_race 1
TOP_reg_races_1   := reg_races 1
TOP_express_share_1 := express_share 1
TOP_ingress_rate_1 := ingress_rate 1
TOP_reset_sweep_1 := reset_sweep 1
TOP_shaped_siblings_1 := shaped_siblings 1
TOP_overhead_race_1 := overhead_race 1
TOP_prio_map_race_1 := prio_map_race 1
TOP_credit_read_1 := credit_read 1
TOP_adm_race_1    := adm_race 1
TOP_line_rate_exact_1 := line_rate_exact 1
TOP_line_rate_exact_2 := line_rate_exact 2 +EXACT_MIX=quad +EXACT_WINDOW=200000
TOP_shaped_sites_1 := shaped_sites 1
TOP_shaped_sites_2 := shaped_sites 2 +SITES_RANDOM +SITES_LENGTHS=uniform
TOP_shaped_nested_1 := shaped_nested 1 +NESTED_LENGTHS=imix
TOP_shaped_nested_2 := shaped_nested 2 +NESTED_LENGTHS=uniform
TOP_shaped_services_18 := shaped_services 18 +SVC_CASE=fixed +SVC_LENGTHS=imix
TOP_shaped_services_2 := shaped_services 2 +SVC_CASE=near +SVC_LENGTHS=uniform
TOP_shaped_services_6 := shaped_services 6 +SVC_CASE=random +SVC_LENGTHS=imix
TOP_shaped_services_busy_1 := shaped_services 1 +SVC_CASE=busy +SVC_LENGTHS=imix
TOP_shaped_services_busy_2 := shaped_services 2 +SVC_CASE=busy +SVC_LENGTHS=uniform
TOP_shaped_services_busy_fast_1 := shaped_services 1 +SVC_CASE=busy_fast +SVC_LENGTHS=imix
TOP_shaped_services_busy_random_3 := shaped_services 3 +SVC_CASE=busy_random +SVC_LENGTHS=imix
TOP_shaped_services_busy_random_4 := shaped_services 4 +SVC_CASE=busy_random +SVC_LENGTHS=uniform
TOP_drain_1       := drain 1
TOP_drain_2       := drain 2 +DRAIN_RANDOM +DRAIN_ROUNDS=6

# Full-length runs outside CI: name, test, seed and plusargs
LONG_line_rate    := line_rate 1 +LR_SIZES=64,65,alternate +LR_MIXES=quad
LONG_shaping      := shaping 1 +SHAPE_SPAN=360000 +SHAPE_COARSE
LONG_lossless     := lossless 1
LONG_pause        := pause 1
LONG_topology     := topology 1
LONG_line_rate_large := line_rate 1 +LR_SIZES=1518,9216,mixed +LR_MIXES=quad
LONG_line_rate_mix16 := line_rate 1 +LR_SIZES=64,65,alternate +LR_MIXES=mix16
LONG_line_rate_mix16_large := line_rate 1 +LR_SIZES=1518,9216,mixed +LR_MIXES=mix16
LONG_pause_toggle := pause_toggle 1 +TOGGLE_FIRST=0 +TOGGLE_LAST=95
LONG_line_rate_mix16_alternate := line_rate 1 +LR_SIZES=alternate +LR_MIXES=mix16
LONG_line_rate_large_mixed := line_rate 1 +LR_SIZES=mixed +LR_MIXES=quad
LONG_line_rate_exact_quad_64 := line_rate_exact 3 +EXACT_MIX=quad +EXACT_LENGTH=64 +EXACT_WINDOW=200000 +EXACT_PLACEMENTS=12
LONG_line_rate_exact_quad_65 := line_rate_exact 4 +EXACT_MIX=quad +EXACT_WINDOW=200000 +EXACT_PLACEMENTS=12
LONG_line_rate_exact_quad_over_64 := line_rate_exact 5 +EXACT_MIX=quad +EXACT_LENGTH=64 +EXACT_OVER=10 +EXACT_WINDOW=200000 +EXACT_PLACEMENTS=8
LONG_line_rate_exact_quad_over_65 := line_rate_exact 6 +EXACT_MIX=quad +EXACT_OVER=10 +EXACT_WINDOW=100000 +EXACT_PLACEMENTS=8
LONG_shaped_sites_uniform := shaped_sites 1 +SITES_LENGTHS=uniform
LONG_shaped_sites_imix_3 := shaped_sites 3 +SITES_RANDOM
LONG_shaped_sites_imix_4 := shaped_sites 4 +SITES_RANDOM
LONG_shaped_sites_imix_5 := shaped_sites 5 +SITES_RANDOM
LONG_shaped_sites_imix_6 := shaped_sites 6 +SITES_RANDOM
LONG_shaped_sites_uniform_3 := shaped_sites 3 +SITES_RANDOM +SITES_LENGTHS=uniform
LONG_shaped_sites_uniform_4 := shaped_sites 4 +SITES_RANDOM +SITES_LENGTHS=uniform
LONG_shaped_sites_uniform_5 := shaped_sites 5 +SITES_RANDOM +SITES_LENGTHS=uniform
LONG_shaped_sites_uniform_6 := shaped_sites 6 +SITES_RANDOM +SITES_LENGTHS=uniform
LONG_shaped_nested_imix_3 := shaped_nested 3 +NESTED_LENGTHS=imix
LONG_shaped_nested_imix_4 := shaped_nested 4 +NESTED_LENGTHS=imix
LONG_shaped_nested_uniform_3 := shaped_nested 3 +NESTED_LENGTHS=uniform
LONG_shaped_nested_uniform_4 := shaped_nested 4 +NESTED_LENGTHS=uniform
LONG_shaped_services_fixed := shaped_services 1 +SVC_CASE=fixed +SVC_LENGTHS=imix +SVC_SPAN=1440000
LONG_shaped_services_near := shaped_services 1 +SVC_CASE=near +SVC_LENGTHS=imix +SVC_SPAN=1440000
LONG_shaped_services_random_1 := shaped_services 1 +SVC_CASE=random +SVC_LENGTHS=imix +SVC_SPAN=720000
LONG_shaped_services_random_2 := shaped_services 2 +SVC_CASE=random +SVC_LENGTHS=uniform +SVC_SPAN=720000
LONG_shaped_services_random_3 := shaped_services 3 +SVC_CASE=random +SVC_LENGTHS=imix +SVC_SPAN=720000
LONG_shaped_services_random_4 := shaped_services 4 +SVC_CASE=random +SVC_LENGTHS=uniform +SVC_SPAN=720000

# Classifier top-level tests: name, test, seed and plusargs
CLS_smoke_1       := smoke 1 +APB_RANDOM_STRB
CLS_parse_1       := parse 1
CLS_police_1      := police 1 +POLICE_CYCLES=20000
CLS_errors_1      := errors 1
CLS_express_1     := express 1
CLS_rate_64_1     := rate 1 +RATE_SIZE=64 +RATE_CYCLES=20000
CLS_rate_64_2     := rate 2 +RATE_SIZE=64 +RATE_POLICERS=random +RATE_CYCLES=20000
CLS_rate_mix_1    := rate 1 +RATE_SIZE=65 +RATE_CYCLES=20000
CLS_rate_mix_2    := rate 2 +RATE_SIZE=1518 +RATE_POLICERS=random +RATE_CYCLES=20000
CLS_rate_mix_3    := rate 3 +RATE_SIZE=9216 +RATE_CYCLES=20000
CLS_rate_mix_4    := rate 4 +RATE_SIZE=mixed +RATE_POLICERS=random +RATE_CYCLES=20000
CLS_mixed_rate_1  := rate 1 +RATE_SIZE=jumbo +RATE_CYCLES=20000
CLS_latency_1     := latency 1
CLS_lookup_1      := lookup 1 +APB_RANDOM_STRB
CLS_backpressure_1 := backpressure 1
CLS_resets_1      := resets 1 +APB_RANDOM_STRB
CLS_sweep_race_1  := sweep_race 1
CLS_table_writes_1 := table_writes 1
CLS_table_writes_2 := table_writes 2
CLS_table_races_1 := table_races 1
CLS_counter_races_1 := counter_races 1
CLS_policer_bounds_1 := policer_bounds 1
CLS_combined_1    := combined 1

# Classifier tests of the reduced configuration: name, test, seed, the
# testbench parameter and plusargs
CLS_small_smoke_1        := smoke 1 -GSMALL=1 +APB_RANDOM_STRB
CLS_small_port_index_1   := port_index 1 -GSMALL=1
CLS_small_entry_fields_1 := entry_fields 1 -GSMALL=1
CLS_small_registers_1    := registers 1 -GSMALL=1 +APB_RANDOM_STRB
CLS_small_random_1       := random 1 -GSMALL=1
CLS_small_random_2       := random 2 -GSMALL=1
CLS_small_rate_64_1      := rate 1 -GSMALL=1 +RATE_SIZE=64 +RATE_CYCLES=20000
CLS_small_rate_64_2      := rate 2 -GSMALL=1 +RATE_SIZE=64 +RATE_POLICERS=random +RATE_CYCLES=20000
CLS_small_rate_65_1      := rate 1 -GSMALL=1 +RATE_SIZE=65 +RATE_CYCLES=20000
CLS_small_rate_2048_1    := rate 3 -GSMALL=1 +RATE_SIZE=2048 +RATE_CYCLES=20000
CLS_small_rate_mixed_1   := rate 1 -GSMALL=1 +RATE_SIZE=mixed +RATE_CYCLES=20000
CLS_small_rate_mixed_2   := rate 2 -GSMALL=1 +RATE_SIZE=mixed +RATE_POLICERS=random +RATE_CYCLES=20000
CLS_small_mixed_rate_1   := rate 1 -GSMALL=1 +RATE_SIZE=jumbo +RATE_CYCLES=20000
CLS_small_latency_1      := latency 1 -GSMALL=1
CLS_small_backpressure_1 := backpressure 1 -GSMALL=1

# Full-length classifier runs outside CI: name, test, seed and plusargs
CLS_LONG_rate_64         := rate 1 +RATE_SIZE=64 +RATE_CYCLES=200000
CLS_LONG_rate_64_random  := rate 2 +RATE_SIZE=64 +RATE_POLICERS=random +RATE_CYCLES=200000
CLS_LONG_rate_65         := rate 1 +RATE_SIZE=65 +RATE_CYCLES=200000
CLS_LONG_rate_1518       := rate 1 +RATE_SIZE=1518 +RATE_POLICERS=random +RATE_CYCLES=200000
CLS_LONG_rate_9216       := rate 1 +RATE_SIZE=9216 +RATE_CYCLES=200000
CLS_LONG_rate_mixed      := rate 1 +RATE_SIZE=mixed +RATE_CYCLES=200000
CLS_LONG_rate_mixed_random := rate 2 +RATE_SIZE=mixed +RATE_POLICERS=random +RATE_CYCLES=200000
CLS_LONG_mixed_rate      := rate 1 +RATE_SIZE=jumbo +RATE_CYCLES=200000
CLS_LONG_sweep_race      := sweep_race 2 +SWEEP_CYCLES=300000
CLS_LONG_table_writes    := table_writes 2 +TABLE_WRITES=400
CLS_LONG_policer_bounds  := policer_bounds 1 +BOUND_CYCLES=2000000 +BOUND_RATE_WINDOW=360000

# Tests that fail today and are listed in the known issues
KNOWN_FAIL        := top_shaping_1

UNIT_NAMES := $(patsubst UNIT_%,%,$(filter UNIT_%,$(.VARIABLES)))
LONG_NAMES := $(patsubst LONG_%,%,$(filter LONG_%,$(.VARIABLES)))
TOP_NAMES  := $(patsubst TOP_%,%,$(filter TOP_%,$(.VARIABLES)))
CLS_NAMES  := $(patsubst CLS_%,%,$(filter-out CLS_LONG_%,$(filter CLS_%,$(.VARIABLES))))
CLS_LONG_NAMES := $(patsubst CLS_LONG_%,%,$(filter CLS_LONG_%,$(.VARIABLES)))
RESULTS    := $(UNIT_NAMES:%=$(LOG)/unit_%.result) $(TOP_NAMES:%=$(LOG)/top_%.result) \
              $(CLS_NAMES:%=$(LOG)/top_cls_%.result)

.PHONY: all ci lint lint-verilator lint-slang lint-cls frames-check frames-check-cls test test-report long elab elab-cls mutants-cls mutant-results clean

all: lint elab frames-check frames-check-cls test

# The proofs, mutants and tests run as one list of jobs, longest first, and
# beside it the coverage build and runs, in two makes that share the jobs of
# this one (CI_RESULTS and CI_COVERAGE in mk/verif.mk). The coverage runs
# wait for their build, and a make takes up a waiting job only once it has
# started every other job of its list, so they have a make of their own. The
# summaries follow in a fixed order once every job has ended.
ci:
	$(MAKE) --no-print-directory lint
	$(MAKE) --no-print-directory elab
	$(MAKE) --no-print-directory frames-check
	$(MAKE) --no-print-directory frames-check-cls
	$(MAKE) --no-print-directory model-cls-test
	@rm -rf $(FORMAL_DIR) $(LOG)/*.result $(MUTANT_RESULTS) $(COV_DIR)/*.result $(COV_DIR)/*.dat $(CLS_MUTANTS)
	@mkdir -p $(FORMAL_DIR) $(LOG)
	@$(MAKE) --no-print-directory $(COV_EXCLUDE)
	@echo "ci: $(words $(CI_RESULTS) $(CI_COVERAGE)) jobs of proofs, mutants, coverage and tests, and the classifier's mutants"
	@{ $(MAKE) --no-print-directory -k --output-sync=target $(CI_COVERAGE) || true; } & \
	 { $(MAKE) --no-print-directory -k --output-sync=target $(CLS_MUTANT_VARS) mutant-results || true; } & \
	 { $(MAKE) --no-print-directory -k --output-sync=target $(CI_RESULTS) || true; }; \
	 wait
	@status=0; \
	 for report in formal-report mutants-report coverage-report test-report; do \
	   $(MAKE) --no-print-directory $$report || status=1; \
	 done; \
	 $(MAKE) --no-print-directory $(CLS_MUTANT_VARS) mutants-report || status=1; \
	 exit $$status

# The classifier's planted faults come from a table of their own. Their
# baselines run in a folder of their own too, so that they never share a
# result file with the test jobs that run beside them.
CLS_MUTANTS     := $(BUILD)/mutants_cls $(BUILD)/log_cls
CLS_MUTANT_VARS := MUTANT_TABLE=dv/cls/mutants/mutants.tsv MUTANT_DIR=$(BUILD)/mutants_cls LOG=$(BUILD)/log_cls

mutants-cls:
	@rm -rf $(CLS_MUTANTS)
	@$(MAKE) --no-print-directory $(CLS_MUTANT_VARS) mutants

mutant-results: $(MUTANT_RESULTS)

# ============================================================================
# Lint
# ============================================================================

# Slang exits with 0 on a warning unless it is given -Werror
lint: lint-verilator lint-slang lint-cls

lint-verilator:
	verilator --lint-only -Wall rtl/bqt_lint.vlt -F rtl/bqt_top.f \
	  -F dv/macros/macros.f --top-module bqt_top

lint-slang:
	slang -Werror -F rtl/bqt_top.f -F dv/macros/macros.f --top bqt_top

# The classifier takes its configuration as a struct parameter, which -G
# cannot set, so the reduced configuration is linted through a top of its own.
CLS_LINT_SMALL := dv/cls/lint/bqt_cls_top_small.sv

lint-cls:
	verilator --lint-only -Wall rtl/bqt_cls_lint.vlt -F rtl/bqt_cls_top.f \
	  -F dv/macros/macros.f --top-module bqt_cls_top
	slang -Werror -F rtl/bqt_cls_top.f -F dv/macros/macros.f --top bqt_cls_top
	verilator --lint-only -Wall rtl/bqt_cls_lint.vlt -F rtl/bqt_cls_top.f \
	  -F dv/macros/macros.f $(CLS_LINT_SMALL) --top-module bqt_cls_top_small
	slang -Werror -F rtl/bqt_cls_top.f -F dv/macros/macros.f $(CLS_LINT_SMALL) \
	  --top bqt_cls_top_small

# ============================================================================
# Tests
# ============================================================================

# Each result file holds pass or fail and the seconds of the run, and the
# summary counts them
test:
	@mkdir -p $(LOG) && rm -f $(LOG)/*.result
	@$(MAKE) --no-print-directory -k $(RESULTS) || true
	@$(MAKE) --no-print-directory test-report

test-report:
	@pass=0; fail=0; known=0; \
	 for r in $(RESULTS); do \
	   name=$$(basename $$r .result); state=$$(awk '{ print $$1 }' $$r 2>/dev/null); state=$${state:-missing}; \
	   if [ "$$state" = pass ]; then pass=$$((pass + 1)); \
	   elif [[ " $(KNOWN_FAIL) " == *" $$name "* ]]; then known=$$((known + 1)); state="$$state (known issue)"; \
	   else fail=$$((fail + 1)); fi; \
	   echo "$$name: $$state"; \
	 done; \
	 echo "known failures: $$known"; \
	 echo "$$pass passed, $$fail failed"; \
	 test $$fail -eq 0

# Verdict and seconds of a run: $(1) command, $(2) log, $(3) closing word
# the log must hold, if any
test_run = start=$$(date +%s); \
           if $(1) > $(2) 2>&1 $(if $(3),&& grep -q "$(3)" $(2)); then state=pass; else state=fail; fi; \
           echo "$$state $$(($$(date +%s) - start))"

$(LOG)/unit_%.result:
	@mkdir -p $(LOG)
	@$(call test_run,$(call sim_unit,$(word 1,$(UNIT_$*)),$(word 2,$(UNIT_$*)),$(word 3,$(UNIT_$*)),$(wordlist 4,9,$(UNIT_$*))),$(LOG)/unit_$*.log) > $@

$(LOG)/top_%.result:
	@mkdir -p $(LOG)
	@$(call test_run,$(call sim_top,$(word 1,$(TOP_$*)),$(word 2,$(TOP_$*)),$(wordlist 3,9,$(TOP_$*))),$(LOG)/top_$*.log,PASSED) > $@

# The classifier's tests share the runner, and a shorter stem picks this
# rule. The combined test runs the classifier into the traffic manager.
$(LOG)/top_cls_%.result:
	@mkdir -p $(LOG)
	@if $(call $(if $(filter combined,$(word 1,$(CLS_$*))),sim_cls_tm,sim_cls_top),$(word 1,$(CLS_$*)),$(word 2,$(CLS_$*)),$(wordlist 3,9,$(CLS_$*))) \
	    > $(LOG)/top_cls_$*.log 2>&1 && grep -q "PASSED" $(LOG)/top_cls_$*.log; then echo pass; else echo fail; fi > $@

# The committed frame libraries must be what their generators write
frames-check:
	@mkdir -p $(BUILD)
	$(PYTHON) dv/tests/cases/gen_frames.py --seed 2026 --out $(BUILD)/frames.hex
	cmp $(BUILD)/frames.hex dv/tests/cases/frames.hex

frames-check-cls:
	@mkdir -p $(BUILD)
	$(PYTHON) dv/tests/cases/gen_cls_frames.py --seed 2027 --out $(BUILD)/cls_frames.hex
	cmp $(BUILD)/cls_frames.hex dv/tests/cases/cls_frames.hex

long:
	@mkdir -p $(LOG)
	@$(MAKE) --no-print-directory -k $(LONG_NAMES:%=$(LOG)/long_%.result) || true
	@$(MAKE) --no-print-directory -k $(CLS_LONG_NAMES:%=$(LOG)/long_cls_%.result) || true
	@for name in $(LONG_NAMES) $(CLS_LONG_NAMES:%=cls_%); do echo "long_$$name: $$(cat $(LOG)/long_$$name.result)"; done

$(LOG)/long_%.result:
	@mkdir -p $(LOG)
	@if $(call sim_top,$(word 1,$(LONG_$*)),$(word 2,$(LONG_$*)),$(wordlist 3,9,$(LONG_$*))) \
	    > $(LOG)/long_$*.log 2>&1 && grep -q "PASSED" $(LOG)/long_$*.log; then echo pass; else echo fail; fi > $@

$(LOG)/long_cls_%.result:
	@mkdir -p $(LOG)
	@if $(call sim_cls_top,$(word 1,$(CLS_LONG_$*)),$(word 2,$(CLS_LONG_$*)),$(wordlist 3,9,$(CLS_LONG_$*))) \
	    > $(LOG)/long_cls_$*.log 2>&1 && grep -q "PASSED" $(LOG)/long_cls_$*.log; then echo pass; else echo fail; fi > $@

# ============================================================================
# Structural check
# ============================================================================

elab: elab-cls
	@mkdir -p $(LOG)
	@$(syn_elab) > $(LOG)/elab.log 2>&1 || (tail -20 $(LOG)/elab.log; false)
	@echo "elab: no latch, loop, undriven or multiply driven net"

elab-cls:
	@mkdir -p $(LOG)
	@$(syn_elab_cls) > $(LOG)/elab_cls.log 2>&1 || (tail -20 $(LOG)/elab_cls.log; false)
	@echo "elab-cls: no latch, loop, undriven or multiply driven net"

clean:
	rm -rf $(BUILD)

# ============================================================================
# Classifier reference model
# ============================================================================

CLS_MODEL_C := dv/cls/model/bqt_cls_model.c

.PHONY: model-cls-test

model-cls-test:
	@mkdir -p $(BUILD)
	$(CC) -std=c99 -pedantic -O2 -flto -Wall -Wextra -Werror -Idv/cls/model -Isw \
	  $(CLS_MODEL_C) dv/cls/model/bqt_cls_model_test.c -o $(BUILD)/bqt_cls_model_test
	$(BUILD)/bqt_cls_model_test
