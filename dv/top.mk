# Top-level tests

SHELL     := /bin/bash
BUILD     ?= build
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
TOP_SEED  ?= 1
TOP_ARGS  ?=

# Keep running past a failed assertion so the figures still print; any %Error fails the test
TOP_RUN_ARGS := +verilator+rand+reset+2 +verilator+error+limit+10000
TOP_DIR   := $(BUILD)/top
TOP_BIN   := $(TOP_DIR)/tb_top
REDUCED_DIR := $(BUILD)/top_reduced
REDUCED_BIN := $(REDUCED_DIR)/tb_top
export TMPDIR ?= /tmp

# Tests run by make top-test, in this order
TOP_TESTS := \
  uc_cell128 \
  uc_cell192 \
  uc_cell256_one_class \
  uc_8x50g \
  uc_mixed_breakout \
  uc_128_adapters \
  uc_backpressure \
  uc_skew \
  plane_loss \
  link_errors \
  breakout_change \
  host_errors \
  reset_mid_traffic \
  link_down_up \
  reg_readback \
  host_stats \
  tput_256 \
  tput_257 \
  tput_281 \
  tput_282 \
  tput_512 \
  tput_1500 \
  tput_9216 \
  tput_1500_plane_down \
  tput_one_beat \
  tput_one_beat_single_voq \
  incast_fairness \
  mc_cell128 \
  mc_cell192 \
  mc_cell256 \
  mc_cell128_one_class \
  mc_cell192_one_class \
  mc_cell256_one_class \
  mc_plane_down_cell128 \
  mc_plane_down_cell256_one_class \
  mc_split_cell128 \
  mc_split_cell192_one_class \
  mc_split_cell256 \
  mc_incast_127 \
  mc_permit_source \
  mc_permit_pool_one \
  mc_idle_rebase_cell128 \
  mc_idle_rebase_cell256_one_class \
  mc_group_write \
  loop_256_cell128_16 \
  loop_512_cell128_16 \
  loop_1500_cell128_16 \
  loop_9216_cell128_16 \
  loop_256_cell256_16 \
  loop_512_cell256_16 \
  loop_1500_cell256_16 \
  loop_9216_cell256_16 \
  loop_256_cell128_128 \
  loop_512_cell128_128 \
  loop_1500_cell128_128 \
  loop_9216_cell128_128 \
  loop_256_cell256_128 \
  loop_512_cell256_128 \
  loop_1500_cell256_128 \
  loop_9216_cell256_128 \
  loop_1500_plane_down \
  loop_1500_plane_fail \
  loop_one_beat \
  loop_skew_lossless \
  loop_seq_wrap \
  loop_incast_120 \
  credit_aging \
  sw_remove_return \
  plane_fail_midpacket \
  lossless_at_buffer_full \
  crc_rate_fault \
  host_statistics \
  sw_remove_status \
  stats_readback \
  mc_backpressure \
  pause_reaction_one_beat \
  credit_after_drain \
  restart_device_alone \
  restart_multicast \
  restart_peer_alone \
  restart_stale_cell \
  unreachable_flush

# Start the longest tests first, so that the run does not end waiting for one of them
TOP_FIRST := \
  loop_9216_cell256_128 \
  loop_seq_wrap \
  loop_256_cell256_128 \
  loop_512_cell256_128 \
  loop_1500_cell256_128 \
  loop_9216_cell128_128 \
  loop_1500_plane_down \
  loop_one_beat \
  loop_1500_plane_fail \
  credit_aging \
  mc_incast_127 \
  incast_fairness
TOP_ORDER := $(filter $(TOP_TESTS),$(TOP_FIRST)) $(filter-out $(TOP_FIRST),$(TOP_TESTS))

# Tests of the reduced layout configuration, run after the longest full-size tests
REDUCED_TESTS := \
  uc_cell128 \
  mc_cell128 \
  mc_plane_down_cell128 \
  restart_device_alone \
  reg_readback

# Run list of configuration and test pairs, results named configuration/test
RUN_LIST := $(addprefix top/,$(filter $(TOP_TESTS),$(TOP_FIRST))) $(addprefix top_reduced/,$(REDUCED_TESTS)) \
            $(addprefix top/,$(filter-out $(TOP_FIRST),$(TOP_TESTS)))

TOP_SV    := dv/tb/tb_port_checker.sv dv/tb/tb_top.sv
TOP_C     := $(wildcard dv/cmodel/*.c)
TOP_H     := $(wildcard dv/cmodel/*.h)
TOP_RTL   := $(shell find rtl -name '*.sv' -o -name '*.f')
MODEL_LIB := $(TOP_DIR)/libbvx_model.a
DPI_INC   := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

TOP_VFLAGS := -Irtl --binary --timing --assert --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -O2 -j $(JOBS) \
              -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: top-test top-build

# A testbench that does not build fails every test
top-test:
	@if ! $(MAKE) --no-print-directory -f dv/top.mk BUILD=$(BUILD) top-build; then \
	  echo "0 passed, $(words $(RUN_LIST)) failed"; exit 1; fi
	@echo "== top-level tests: $(words $(TOP_TESTS)) full-size and $(words $(REDUCED_TESTS)) reduced, seed $(TOP_SEED), logs in $(TOP_DIR) and $(REDUCED_DIR)"
	@rm -f $(TOP_DIR)/*.result $(REDUCED_DIR)/*.result
	@printf '%s\n' $(RUN_LIST) | xargs -P $(JOBS) -I{} bash -c '\
	  start=$$(date +%s); \
	  test=$$(basename {}); \
	  $(BUILD)/$$(dirname {})/tb_top +test=$$test +seed=$(TOP_SEED) $(TOP_RUN_ARGS) $(TOP_ARGS) > $(BUILD)/{}.log 2>&1; \
	  status=$$?; \
	  if [ $$status -eq 0 ] && grep -q "^PASS $$test:" $(BUILD)/{}.log && ! grep -q "%Error" $(BUILD)/{}.log; then \
	    result=passed; else result=failed; fi; \
	  echo $$result > $(BUILD)/{}.result; \
	  report="-- {} $$result in $$(( $$(date +%s) - start )) s"; \
	  figures=$$(grep -h "^make top-test" $(BUILD)/{}.log); \
	  [ -n "$$figures" ] && report="$$report"$$'"'"'\n'"'"'"$$figures"; \
	  if [ $$result = failed ]; then \
	    reasons=$$(grep -m 4 -E "ERROR|%Error|%Fatal|watchdog" $(BUILD)/{}.log | cut -c1-200 | sed "s/^/   /"); \
	    report="$$report"$$'"'"'\n'"'"'"$$reasons"; \
	  fi; \
	  printf "%s\n" "$$report"'
	@passed=0; failed=0; unknown=0; \
	 for run in $(RUN_LIST); do \
	   if grep -q passed $(BUILD)/$$run.result 2>/dev/null; then passed=$$((passed + 1)); continue; fi; \
	   failed=$$((failed + 1)); \
	   name=$$(basename $$run); [ $$(dirname $$run) = top_reduced ] && name=reduced/$$name; \
	   if grep -qE "^$$name[[:space:]]" dv/known_failures.txt 2>/dev/null; then echo "KNOWN FAILURE: $$name"; \
	   else unknown=$$((unknown + 1)); fi; \
	 done; \
	 echo "$$passed passed, $$failed failed"; \
	 [ $$unknown -eq 0 ]

top-build: $(TOP_BIN) $(REDUCED_BIN)

$(MODEL_LIB): $(TOP_C) $(TOP_H)
	@mkdir -p $(TOP_DIR)/model
	@echo "== build reference model"
	@for f in $(TOP_C); do \
	  gcc -O2 -std=c11 -Wall -Wextra -I$(DPI_INC) -Idv/cmodel -c $$f -o $(TOP_DIR)/model/$$(basename $$f .c).o || exit 1; \
	done
	@ar rcs $@ $(TOP_DIR)/model/*.o

$(TOP_BIN): $(MODEL_LIB) $(TOP_SV) $(TOP_RTL)
	@echo "== build top-level testbench"
	@rm -f $@
	@env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(VERILATOR) $(TOP_VFLAGS) --build-jobs $(JOBS) -Mdir $(TOP_DIR)/obj -f rtl/bvx_top.f -f rtl/bvx_checkers.f $(TOP_SV) \
	  --top-module tb_top -o $(abspath $(TOP_BIN)) -LDFLAGS "$(abspath $(MODEL_LIB)) -lz -lm" \
	  > $(TOP_DIR)/build.log 2>&1 || (tail -40 $(TOP_DIR)/build.log; exit 1)

$(REDUCED_BIN): $(MODEL_LIB) $(TOP_SV) $(TOP_RTL)
	@echo "== build top-level testbench of the reduced configuration"
	@mkdir -p $(REDUCED_DIR)
	@rm -f $@
	@env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(VERILATOR) $(TOP_VFLAGS) --build-jobs $(JOBS) -Mdir $(REDUCED_DIR)/obj -f rtl/bvx_top_reduced.f -f rtl/bvx_checkers.f $(TOP_SV) \
	  --top-module tb_top -o $(abspath $(REDUCED_BIN)) -LDFLAGS "$(abspath $(MODEL_LIB)) -lz -lm" \
	  > $(REDUCED_DIR)/build.log 2>&1 || (tail -40 $(REDUCED_DIR)/build.log; exit 1)
