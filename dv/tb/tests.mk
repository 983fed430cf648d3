# Top-level tests: one testbench binary, run once per test with +TEST=name
TOP_TESTS := bf16_sum bag_one multi dims empty_one oob_zero stride72 negzero malformed rowerr reset util log_overflow \
             abort abort_one abort_idle fault_order cpl_order fairness fairness_mixed isolation \
             util_one_queue wr_slow ctl_blocked mean_short \
             cache_hot cache_abort_merge cache_slverr_merge cache_rewrite cache_waymask cache_random cache_reset \
             cache_bursts
TOP_TESTS += rsv_limit inval_active stress_long_s1 stress_long_s2 stress_long_s3 init_states
TOP_TESTS += desc_range offset_edges disable_busy cpl_response
TOP_TESTS += abort_grant
TOP_TESTS += axi_reads axi_writes quota_caps array_unused freeze_abort write_err long_bags
TOP_TESTS += upd_sgd upd_adagrad upd_stride72 upd_rowerr upd_graderr upd_werr upd_abort upd_repeat upd_slow_wr \
             upd_fairness upd_reset upd_util_sgd upd_util_adagrad upd_validate upd_stress upd_split_werr
TOP_TESTS += cache_inval_rewrite
TOP_TESTS += zero_weight slot_extent
TOP_TESTS += isolation_rst wr_slow_rst upd_slow_wr_rows
TOP_TESTS += abort_slow_rows abort_random_stop upd_abort_stop
TOP_TESTS += abort_faults

TOP_TB      := dv/tb/emp_tb_if.sv dv/tb/emp_tb_pkg.sv dv/tb/emp_axi_mem.sv dv/tb/tb_top.sv
TOP_INC     := $(wildcard dv/tb/*.svh)
TOP_CHK     := $(wildcard dv/checkers/*.sv)
TOP_MODEL_C := $(wildcard dv/model/emp_model*.c)
TOP_MODEL_O := $(TOP_MODEL_C:dv/model/%.c=$(BUILD)/top/model/%.o)
MODEL_CC    ?= gcc
TOP_EXTRA   ?=
MODEL_CFLAGS := -O2 -std=c11 -ffp-contract=off -fno-fast-math -Wall

$(BUILD)/top/model/%.o: dv/model/%.c
	@mkdir -p $(dir $@)
	$(MODEL_CC) $(MODEL_CFLAGS) -c $< -o $@

$(BUILD)/top/Vtb_top: $(RTL_SRC) $(RTL_F) $(TOP_TB) $(TOP_CHK) $(TOP_INC) dv/model/emp_model_dpi.svh $(TOP_MODEL_O) dv/tb/tests.mk
	@mkdir -p $(BUILD)/top
	$(VERILATOR) $(SIMFLAGS) -Idv/model -Idv/tb -f $(RTL_F) $(TOP_EXTRA) $(TOP_CHK) $(TOP_TB) $(abspath $(TOP_MODEL_O)) \
	  --top-module tb_top -Mdir $(BUILD)/top -o Vtb_top >$(BUILD)/top.build.log 2>&1 || (tail -n 40 $(BUILD)/top.build.log; exit 1)

run-top-%:
	@mkdir -p $(BUILD)/top
	$(if $(RUN_ONLY),,$(MAKE) --no-print-directory $(BUILD)/top/Vtb_top)
	cd $(BUILD)/top && ./Vtb_top +TEST=$* $(RUNFLAGS)

# init_states runs once per initial-state seed and passes only if every run passes. The coverage
# flow calls the binary directly and so takes one seed.
INIT_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16

run-top-init_states:
	@mkdir -p $(BUILD)/top
	$(if $(RUN_ONLY),,$(MAKE) --no-print-directory $(BUILD)/top/Vtb_top)
	@cd $(BUILD)/top && failed=""; \
	for seed in $(INIT_SEEDS); do \
	  ./Vtb_top +TEST=init_states +verilator+rand+reset+2 +verilator+seed+$$seed +SEED=$$seed >init_states.$$seed.log 2>&1; \
	  grep -q '^TEST PASSED' init_states.$$seed.log || { failed="$$failed $$seed"; tail -n 3 init_states.$$seed.log; }; \
	done; \
	if [ -z "$$failed" ]; then echo "TEST PASSED"; else echo "init_states: failed from seeds$$failed"; exit 1; fi
