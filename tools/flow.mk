# ============================================================================
# flow.mk
# Simulator and synthesis tool commands for the Makefile
# ============================================================================

SIM          := poppy sim --timescale 1ps/1ps
SYN          := gatesyn

# A test simulates on one thread, because make runs a test on every core.
# Poppy otherwise starts a thread per core in each run.
SIM_THREADS  ?= 1

# Top-level test: $(1) test name, $(2) seed, $(3) plusargs
sim_top = $(SIM) --threads $(SIM_THREADS) -F rtl/bqt_top.f -F dv/macros/macros.f -F dv/tb/bqt_tb.f \
          $(MODEL_C) --top bqt_tb --seed $(2) \
          --two-state=random:$(2) --two-state-module bqt_top +TEST=$(1) $(3)

# Classifier top-level test: $(1) test name, $(2) seed, $(3) plusargs
sim_cls_top = $(SIM) -F rtl/bqt_cls_top.f -F dv/macros/macros.f -F dv/cls/tb/bqt_cls_tb.f \
              $(MODEL_CLS_C) --top bqt_cls_tb --seed $(2) \
              --two-state=random:$(2) --two-state-module bqt_cls_top +TEST=$(1) $(3)

# Classifier driving the traffic manager: the same arguments
sim_cls_tm = $(SIM) -F rtl/bqt_top.f -F rtl/bqt_cls_top.f -F dv/macros/macros.f -F dv/cls/tb/bqt_cls_tm_tb.f \
             $(MODEL_CLS_C) --top bqt_cls_tm_tb --seed $(2) --two-state=random:$(2) \
             --two-state-module bqt_cls_top --two-state-module bqt_top +TEST=$(1) $(3)

# Unit test: $(1) file list, $(2) top module, $(3) seed, $(4) parameters
sim_unit = $(SIM) --threads $(SIM_THREADS) -f $(1) --top $(2) --seed $(3) $(4)

# Added to a test's arguments: compile without running, or end at the tenth error
SIM_NO_RUN    := --lint-only
SIM_FAIL_FAST := --stop-after-errors 10

# Log line of an error, a fatal or a failed assertion, as an extended regex
SIM_FAIL_LINE := ^(ERROR|FATAL):

# Structural check of the whole design
MACRO_MODELS := $(wildcard dv/macros/*.v)
syn_elab = $(SYN) lint --top bqt_top --rules chip --no-latches \
           $(foreach m,$(MACRO_MODELS),--ours $(m)) -F rtl/bqt_top.f

# Structural check of the classifier
syn_elab_cls = $(SYN) lint --top bqt_cls_top --rules chip --no-latches \
               $(foreach m,$(MACRO_MODELS),--ours $(m)) -F rtl/bqt_cls_top.f
