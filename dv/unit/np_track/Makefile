# Read path unit tests on Verilator: default tag count, both ends of the range, and the
# atomic tests at the largest lock table.
# timeout64 waits for two age ticks at the longest timeout, some nine million cycles,
# and is left out of the default run because it takes over ten minutes.

REPO := $(abspath ../../..)
include $(REPO)/tools/tools.mk
BUILD_DIR ?= $(REPO)/build/unit/np_track
CONFIGS ?= tags256 tags32 tags512 locks64
QUAR_LOG2 ?= 14

TESTS_common := test_reads_basic test_row_pop_as_ready test_full_table_far_down test_staging_worst_order \
  test_one_tag_per_512_byte_read test_slot_held_while_rows_wait test_atomic_ops test_atomic_hot_line \
  test_atomic_far_down test_containment_full_tables test_timeout_not_behind_landings \
  test_requester_down_rows_fetched_ahead test_far_down_flush_counts_input_buffer \
  test_far_down_partly_answered_read test_far_down_rest_after_served_piece \
  test_far_down_cut_reads_full_table test_far_down_cut_long_reads_full_table \
  test_native_bad_completion_releases_line \
  test_completion_just_before_far_drop test_completion_cut_in_header_beat \
  test_timeouts_waiting_for_tags test_far_down_waiting_requests_share_abort_rate
TESTS_tags256 := $(TESTS_common) test_reads_every_size test_small_alignments \
  test_unexpected_and_bad_completions test_status_and_poison test_timeout_short \
  test_expired_behind_held_splitter \
  test_tag_quarantine test_requester_down_orphans test_requester_down_input_buffer \
  test_requester_down_at_command test_requester_down_buffered_commands test_requester_down_held_headers \
  test_inflight_counts test_far_down_mixed_paths test_atomic_errors test_atomic_timeout \
  test_atomic_reads_slow_egress test_engine_ends_pass_tracker_ends \
  test_inflight_counts_lookup \
  test_timeout_log_has_no_header test_open_count_every_end
TESTS_tags32 := $(TESTS_common)
TESTS_timeout64 := test_timeout_64ms
# The atomic tests of the default build alone, for the mutants of the atomic engine
TESTS_atomics := test_atomic_ops test_atomic_hot_line test_atomic_errors test_atomic_timeout \
  test_atomic_far_down test_containment_full_tables
TESTS_tags512 := $(TESTS_common) test_flush_512_tags_in_400_cycles test_far_down_mixed_paths \
  test_open_hold_level
TESTS_locks64 := $(TESTS_atomics) test_engine_ends_pass_tracker_ends \
  test_atomic_timeouts_together_in_engine test_atomic_timeouts_together_in_queue \
  test_atomic_timeouts_together_behind_waiting_head \
  test_atomic_timeouts_alternating_behind_waiting_head test_atomic_and_read_timeouts_together

JOBS ?= 3

.PHONY: all $(CONFIGS) timeout64 atomics sim-test

# The builds are independent, so they run side by side
all:
	$(MAKE) --jobs=$(JOBS) --keep-going $(CONFIGS)

TAGS_tags256 := 256
TAGS_tags32 := 32
TAGS_tags512 := 512
TAGS_timeout64 := 256
TAGS_atomics := 256
TAGS_locks64 := 256
LOCKS_locks64 := 64

# An old results file would let the simulator's makefile skip the run, so it goes first
$(CONFIGS) timeout64 atomics:
	rm -f $(BUILD_DIR)/$@/results.xml
	$(MAKE) -f $(CURDIR)/cocotb.mk NP_TAGS=$(TAGS_$@) NP_LOCKS=$(LOCKS_$@) QUAR_LOG2=$(QUAR_LOG2) \
	  NP_TESTS='$(TESTS_$@)' \
	  SIM_BUILD=$(BUILD_DIR)/$@ COCOTB_RESULTS_FILE=$(BUILD_DIR)/$@/results.xml
	python3 $(CURDIR)/check_results.py $(BUILD_DIR)/$@/results.xml

# The default tag count on the simulator of the make include, without the two
# longest tests, which take over a minute there
include $(REPO)/tools/tools.mk

TESTS_simulator := $(filter-out test_reads_every_size test_tag_quarantine,$(TESTS_tags256))

SIM_DIR := $(BUILD_DIR)/simulator
SIM_SOURCES := $(addprefix $(REPO)/,rtl/common/edy_ram_pkg.sv rtl/common/edy_ram_macro.sv \
  rtl/common/edy_ram_sp.sv rtl/common/edy_fifo.sv $(shell cat $(REPO)/rtl/np/np.f) \
  rtl/common/edy_atomic_alu.sv $(shell cat $(REPO)/rtl/np/np_chk.f))
SIM_TOP := edy_np_path
SIM_DUT := edy_np_path
SIM_MODULES := test_np_track
SIM_PATH := $(CURDIR):$(REPO)/dv/unit/xlate
SIM_PARAMS := -DEDY_RAM_BEHAVIOURAL -GN_TAG=$(TAGS_tags256) -GQUAR_LOG2=$(QUAR_LOG2)
SIM_VARS := NP_TAGS=$(TAGS_tags256) QUAR_LOG2=$(QUAR_LOG2) NP_TESTS='$(TESTS_simulator)'
include $(REPO)/dv/unit/simulator.mk
