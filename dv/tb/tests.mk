# Karnal-TM top-level tests

TOP_TESTS := smoke csr_reset speeds sizes tx_backpressure errors cases mid_commit \
             reset_rx reset_tx pfc_midframe pfc_zero_refresh pfc_speed_change dr8_order \
             return_order mc_two_prios lossless_xon lossy_limits pfc_refresh rx_cut incast pfc_latency \
             throughput
TOP_TESTS += queue_limit_edge classify_dscp desc_exhaust mc_lossless_flood mc_bad_discard \
             strict_cnp oversize_near_full lossy_beside_headroom
TOP_LARGE_TESTS := large_throughput large_incast
TOP_TESTS += uniform
TOP_TESTS += mc_xoff
TOP_TESTS += pool_xoff xon_pool_edge
TOP_TESTS += commit_reserve_swap
TOP_TESTS += desc_drop
TOP_TESTS += return_reserve_order return_stale_copy pfc_xon_during_refresh incast_reverse_jumbo
TOP_LARGE_TESTS += large_uniform
TOP_LARGE_TESTS += large_mc_fanout
TOP_TESTS += pfc_tx_disable pfc_rx_disable pfc_pause_exact pfc_short_pause dwrr_pause quantum_zero \
             pool_rotation pfc_ignored disc_alloc
TOP_LARGE_TESTS += large_underrun
TOP_TESTS += shaper_rates shaper_port shaper_dwrr shaper_pause wd_deadlock wd_storm wd_headroom \
             mc_paused_port counters
TOP_TESTS += port_shaper_line
TOP_LARGE_TESTS += large_port_shaper_line
TOP_TESTS += wred_curve ecn_edit cnp_paused wred_drop dcqcn
TOP_LARGE_TESTS += large_dcqcn
TOP_TESTS += mc_repl_fill
TOP_TESTS += mesh mesh69
TOP_LARGE_TESTS += large_mesh large_mesh69
TOP_TESTS += desc_xoff repl_xoff
TOP_TESTS += mc_queue_limit
TOP_TESTS += commit_split_frame commit_split_map commit_split_lossless
TOP_TESTS += lossless_toggle_xoff wred_class_commit lossless_toggle_free
TOP_TESTS += reserve_lowered reserve_pool_gap
TOP_TESTS += queue_limit_two_senders queue_limit_discard
TOP_TESTS += wd_drain_lossless release_congest release_congest_one_pair release_record_lossless \
             release_record_lossless_all
TOP_TESTS += release_record_full
TOP_TESTS += headroom_limit_grows
TOP_TESTS += headroom_lowered
TOP_TESTS += headroom_lower_steps headroom_pool_gap
TOP_TESTS += mc_lossless_short
TOP_LARGE_TESTS += large_mc_lossless_short
TOP_LARGE_TESTS += large_release_record
TOP_TESTS += reserve_raise_steps reserve_raise_gap
TOP_TESTS += stamp_order_burst prio_group_clamp short_ethertype

# Measurement windows of the large full-mesh tests in make test, shorter than
# those of their figures, which make top-NAME-full measures
SHORT_large_mesh := +WINDOW=30000
SHORT_large_mesh69 := +WINDOW=20000

TB_FILES := dv/tb/krn_tb_if.sv dv/tb/krn_tb_pkg.sv dv/tb/krn_tb_cover.sv dv/tb/krn_tb_idle_probe.sv \
            dv/tb/krn_tb_record_probe.sv dv/tb/tb_top.sv
TB_DEPS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tlm/*.svh) $(wildcard rtl/*/*.sv rtl/*/*.svh) rtl/large.f rtl/small.f
TB_INC := +incdir+$(KRN_ROOT)/dv/tb +incdir+$(KRN_ROOT)/dv/tlm

.PHONY: top gen-cases

top: $(addprefix top-,$(TOP_TESTS))

# build the testbench once per build
$(BUILD)/top/reduced/Vtb: $(BUILD)/reduced.f

$(BUILD)/top/%/Vtb: $(TB_DEPS)
	@mkdir -p $(BUILD)/top/$*
	@echo "top: building the $* build"
	@$(VERILATOR) $(VFLAGS) $(if $(filter small,$*),$(COVFLAGS)) -Wno-WIDTH -Wno-CASEINCOMPLETE -f $(call file_list,$*) $(TB_INC) $(TB_FILES) \
	  --top-module tb_top -Mdir $(BUILD)/top/$* -o Vtb > $(BUILD)/top/$*/build.log 2>&1 \
	  || (tail -40 $(BUILD)/top/$*/build.log; exit 1)

gen-cases: dv/tests/cases/frames.hex

dv/tests/cases/frames.hex: scripts/gen_cases.py
	@python3 scripts/gen_cases.py $@

.SECONDEXPANSION:

top_build = $(if $(filter large_%,$(1)),large,small)

# plusargs of a test that make test runs shorter than its full run (FULL=1)
short_args = $(if $(filter 1,$(FULL)),,$(SHORT_$(1)))

top-%: $(BUILD)/top/$$(call top_build,$$*)/Vtb
	@rm -rf $(BUILD)/top/$(call top_build,$*)/$*
	@mkdir -p $(BUILD)/top/$(call top_build,$*)/$*
	@echo "top-$*: running seed $(SEED) on the $(call top_build,$*) build$(if $(call short_args,$*), \
	  shortened with $(call short_args,$*) (make top-$*-full for the full run))"
	@$(BUILD)/top/$(call top_build,$*)/Vtb $(RUNFLAGS) +TEST=$* $(call short_args,$*) \
	  +OUT=$(BUILD)/top/$(call top_build,$*)/$* +CASES=dv/tests/cases/frames.hex \
	  | tee $(BUILD)/top/$(call top_build,$*)/$*/run.log; test $${PIPESTATUS[0]} -eq 0
	@python3 scripts/check_pcap.py $(BUILD)/top/$(call top_build,$*)/$* \
	  | tee -a $(BUILD)/top/$(call top_build,$*)/$*/run.log; test $${PIPESTATUS[0]} -eq 0
	@echo "PASS" | tee -a $(BUILD)/top/$(call top_build,$*)/$*/run.log

# full run of a test that make test shortens
top-%-full:
	@$(MAKE) --no-print-directory top-$* FULL=1

# reduced build, for the gate-level flow only
top-reduced-%: $(BUILD)/top/reduced/Vtb
	@rm -rf $(BUILD)/top/reduced/$*
	@mkdir -p $(BUILD)/top/reduced/$*
	@echo "top-reduced-$*: running seed $(SEED) on the reduced build"
	@$(BUILD)/top/reduced/Vtb $(RUNFLAGS) +TEST=$* +OUT=$(BUILD)/top/reduced/$* +CASES=dv/tests/cases/frames.hex \
	  | tee $(BUILD)/top/reduced/$*/run.log; test $${PIPESTATUS[0]} -eq 0
	@python3 scripts/check_pcap.py $(BUILD)/top/reduced/$* | tee -a $(BUILD)/top/reduced/$*/run.log; \
	  test $${PIPESTATUS[0]} -eq 0
	@echo "PASS" | tee -a $(BUILD)/top/reduced/$*/run.log
