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
  tput_128_adapters \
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
  mc_permit_lost_ask \
  mc_permit_lost_give \
  mc_permit_lost_done \
  mc_permit_lost_free \
  mc_permit_self_group \
  mc_permit_reset_source \
  mc_permit_reset_home \
  mc_permit_incast_127_plane_fail \
  mc_permit_pool_refused \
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
  reset_first_access \
  restart_peer_access \
  restart_limit_irq \
  lnk_xoff_stall \
  unreachable_flush \
  cfg_link_return \
  cfg_plane_cancel \
  cfg_port_rate \
  cfg_sched_weights \
  cfg_mc_group_drained \
  cfg_port_map_move \
  cfg_lossless_class \
  tput_one_beat_seven_peers \
  ecs_strict_port \
  ecs_port_quanta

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
  mc_permit_lost_ask \
  mc_permit_lost_give \
  mc_permit_incast_127_plane_fail \
  incast_fairness
TOP_ORDER := $(filter $(TOP_TESTS),$(TOP_FIRST)) $(filter-out $(TOP_FIRST),$(TOP_TESTS))

# Random configurations, one run per seed of the CI list, named test.seed
RANDOM_SEEDS := $(shell sed -e 's/\#.*//' dv/tests/cases/random_seeds.txt)
RANDOM_RUNS  := $(addprefix random_config.,$(RANDOM_SEEDS))
SEEDS        ?= 20
REGRESS_FROM ?= 1000
REGRESS_JOBS ?= 2

# Throughput tests, run by make perf with several seeds
PERF_TESTS := $(filter tput_% loop_%,$(TOP_TESTS))
PERF_TESTS := $(filter-out loop_skew_lossless loop_seq_wrap loop_incast_120,$(PERF_TESTS))
PERF_SEEDS ?= 1 2 3
PERF_JOBS  ?= 2

# Tests of the reduced layout configuration, run after the longest full-size tests. An entry named
# test.seed runs that seed instead of TOP_SEED.
REDUCED_TESTS := \
  uc_cell128 \
  mc_cell128 \
  mc_plane_down_cell128 \
  restart_device_alone \
  ing_strict_class \
  ing_split_uc_mc \
  cfg_lane_group_drain \
  vca_sent_total \
  lnk_xoff_stall \
  restart_short_limit \
  restart_enable_edge \
  reg_readback \
  ecs_shaper_startup \
  ecs_strict_class \
  ecs_source_quanta \
  ecs_source_quanta_512 \
  ecs_source_quanta_512.2 \
  ecs_source_lone_quantum \
  ecs_source_lone_quantum.2 \
  ecs_source_lone_quantum.3 \
  ero_overrun_release \
  ero_group_bursts \
  ero_group_bursts.2 \
  htx_lane_shares \
  htx_lane_shares.3 \
  htx_lane_shares_four_ports \
  htx_lane_shares_four_ports.3 \
  htx_lane_shares_cell192 \
  htx_lane_shares_cell192.3 \
  htx_lane_shares_cell192_four_ports \
  htx_lane_shares_cell192_four_ports.3 \
  htx_lane_shares_cell256 \
  htx_lane_shares_cell256.3 \
  htx_lane_shares_cell256_four_ports \
  htx_lane_shares_cell256_four_ports.3 \
  htx_lane_shares_one_beat \
  htx_lane_shares_one_beat.3 \
  htx_lane_shares_one_beat_four_ports \
  htx_lane_shares_one_beat_four_ports.3 \
  htx_lane_shares_one_beat_cell256 \
  htx_lane_shares_one_beat_cell256.3 \
  unreachable_flush_traffic \
  reset_one_edge \
  reset_one_edge.2 \
  dsp_stress_random \
  dsp_stress_random.276000824 \
  dsp_stress_random.262000782 \
  dsp_flight_hold

# Run list of configuration and test pairs, results named configuration/test
RUN_LIST := $(addprefix top/,$(filter $(TOP_TESTS),$(TOP_FIRST)) $(RANDOM_RUNS)) $(addprefix top_reduced/,$(REDUCED_TESTS)) \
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

.PHONY: top-test top-build top-sanitize perf regress top-cover-build coverage

# A testbench that does not build fails every test
top-test:
	@if ! $(MAKE) --no-print-directory -f dv/top.mk BUILD=$(BUILD) top-build; then \
	  echo "0 passed, $(words $(RUN_LIST)) failed"; exit 1; fi
	@echo "== top-level tests: $(words $(TOP_TESTS)) full-size with seed $(TOP_SEED), $(words $(RANDOM_RUNS)) random configurations and $(words $(REDUCED_TESTS)) reduced, logs in $(TOP_DIR) and $(REDUCED_DIR)"
	@rm -f $(TOP_DIR)/*.result $(REDUCED_DIR)/*.result
	@printf '%s\n' $(RUN_LIST) | xargs -P $(JOBS) -I{} bash -c '\
	  start=$$(date +%s); \
	  test=$$(basename {}); seed=$(TOP_SEED); \
	  case $$test in *.*) seed=$${test#*.}; test=$${test%%.*};; esac; \
	  $(BUILD)/$$(dirname {})/tb_top +test=$$test +seed=$$seed $(TOP_RUN_ARGS) $(TOP_ARGS) > $(BUILD)/{}.log 2>&1; \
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

perf: $(TOP_BIN)
	dv/perf.sh $(TOP_BIN) $(TOP_DIR)/perf $(PERF_JOBS) "$(PERF_SEEDS)" $(PERF_TESTS)

regress: $(TOP_BIN)
	dv/regress.sh $(TOP_BIN) $(TOP_DIR)/regress $(REGRESS_JOBS) $(REGRESS_FROM) $(SEEDS)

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

# Reference model under AddressSanitizer and UndefinedBehaviorSanitizer, linked with the design that top-build made
SAN_TESTS ?= stats_readback credit_aging restart_peer_alone mc_incast_127 uc_cell128
SAN_JOBS  ?= 2
SAN_DIR   := $(TOP_DIR)/sanitize
SAN_LIB   := $(SAN_DIR)/libbvx_model.a
SAN_BIN   := $(SAN_DIR)/tb_top
SAN_FLAGS := -fsanitize=address,undefined -fno-omit-frame-pointer -fno-sanitize-recover=all

# The model keeps its packet records to the end, so leak reports are turned off
SAN_ENV   := ASAN_OPTIONS=detect_leaks=0:abort_on_error=0 UBSAN_OPTIONS=print_stacktrace=1:halt_on_error=1

$(SAN_LIB): $(TOP_C) $(TOP_H)
	@mkdir -p $(SAN_DIR)/model
	@echo "== build reference model with $(SAN_FLAGS)"
	@for f in $(TOP_C); do \
	  gcc -O1 -g -std=c11 -Wall -Wextra $(SAN_FLAGS) -DBVX_SANITIZE -I$(DPI_INC) -Idv/cmodel -c $$f \
	    -o $(SAN_DIR)/model/$$(basename $$f .c).o || exit 1; \
	done
	@rm -f $@
	@ar rcs $@ $(SAN_DIR)/model/*.o

# Link the verilated design of the last top-build again, so that only the model is rebuilt
$(TOP_DIR)/obj/Vtb_top__ALL.a:
	@echo "no verilated design in $(TOP_DIR)/obj, run top-build first"; exit 1

$(SAN_BIN): $(SAN_LIB) $(TOP_DIR)/obj/Vtb_top__ALL.a
	@echo "== link sanitizer testbench"
	@g++ $(SAN_FLAGS) -o $@ $(TOP_DIR)/obj/verilated*.o $(TOP_DIR)/obj/Vtb_top__ALL.a $(SAN_LIB) -lz -lm -pthread -latomic

top-sanitize: $(SAN_BIN)
	@echo "== sanitizer runs: $(SAN_TESTS), seed $(TOP_SEED), logs in $(SAN_DIR)"
	@rm -f $(SAN_DIR)/*.result
	@printf '%s\n' $(SAN_TESTS) | xargs -P $(SAN_JOBS) -I{} bash -c '\
	  start=$$(date +%s); \
	  $(SAN_ENV) $(SAN_BIN) +test={} +seed=$(TOP_SEED) $(TOP_RUN_ARGS) > $(SAN_DIR)/{}.log 2>&1; \
	  if grep -qE "runtime error|AddressSanitizer|UndefinedBehaviorSanitizer" $(SAN_DIR)/{}.log; then \
	    result="sanitizer report"; \
	  elif ! grep -qE "^(PASS|FAIL) {}:" $(SAN_DIR)/{}.log; then \
	    result="no end of test"; \
	  else \
	    result=clean; \
	  fi; \
	  echo "$$result" > $(SAN_DIR)/{}.result; \
	  echo "-- {} $$result in $$(( $$(date +%s) - start )) s, test $$(grep -ohE "^(PASS|FAIL) {}" $(SAN_DIR)/{}.log | cut -d" " -f1)"; \
	  [ "$$result" = clean ] || grep -m 6 -E "runtime error|ERROR: AddressSanitizer|SUMMARY|#[0-5] " $(SAN_DIR)/{}.log | cut -c1-200 | sed "s/^/   /"'
	@clean=0; reported=0; \
	 for t in $(SAN_TESTS); do \
	   if grep -qx clean $(SAN_DIR)/$$t.result 2>/dev/null; then clean=$$((clean + 1)); else reported=$$((reported + 1)); fi; \
	 done; \
	 echo "$$clean passed, $$reported failed"; \
	 [ $$reported -eq 0 ]

# Coverage build of the full-size testbench with the functional cover points bound in
COVER_DIR := $(BUILD)/cover/top
COVER_BIN := $(COVER_DIR)/tb_top
COVER_SV  := dv/cover/bvx_cover.sv dv/cover/bvx_cover_bind.sv

# Tests that make coverage runs: the corner cases, errors, resets and restarts, and a few configurations.
# Set COVER_TESTS="$(TOP_TESTS)" for the whole list of make top-test.
COVER_TESTS ?= \
  loop_seq_wrap \
  plane_fail_midpacket \
  credit_after_drain \
  breakout_change \
  lossless_at_buffer_full \
  host_errors \
  link_errors \
  unreachable_flush \
  restart_peer_alone \
  reset_mid_traffic \
  uc_skew \
  stats_readback \
  mc_cell192_one_class \
  uc_mixed_breakout \
  mc_permit_pool_refused \
  random_config.1

top-cover-build: $(COVER_BIN)

$(COVER_BIN): $(MODEL_LIB) $(TOP_SV) $(COVER_SV) $(TOP_RTL)
	@echo "== build top-level testbench with coverage"
	@mkdir -p $(COVER_DIR)
	@rm -f $@
	@env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(VERILATOR) $(TOP_VFLAGS) --coverage-line --coverage-user --build-jobs $(JOBS) \
	  -Mdir $(COVER_DIR)/obj -f rtl/bvx_top.f -f rtl/bvx_checkers.f $(TOP_SV) $(COVER_SV) \
	  --top-module tb_top -o $(abspath $(COVER_BIN)) -LDFLAGS "$(abspath $(MODEL_LIB)) -lz -lm" \
	  > $(COVER_DIR)/build.log 2>&1 || (tail -40 $(COVER_DIR)/build.log; exit 1)

# Unit testbenches that make coverage builds and runs
COVER_UNITS ?= $(notdir $(wildcard dv/unit/*))

coverage: $(COVER_BIN)
	COVER_UNITS="$(COVER_UNITS)" dv/cover/run.sh $(BUILD)/cover $(COVER_BIN) $(JOBS) $(COVER_TESTS)
