# Top-level testbench targets, included by the top Makefile

TB_TESTS ?= smoke_nv12 smoke_p010 readback_hits wrap jobs_back_to_back latency reset_traffic frame_end \
  rewrite_tiles parity_repeat late_write_response rejected_burst job_switch_late \
  region_full miss_run advance_queue intra_skip campaign_ci detection_ci
TB_SEED ?= 1

# Every test runs, and the target fails if any of them did
.PHONY: tb-test perf
tb-test:
	@failed=0; for test in $(TB_TESTS); do \
	  dv/tb/run.sh $$test $(TB_SEED) || failed=1; \
	done; exit $$failed

perf:
	dv/tb/run.sh perf_p010 $(TB_SEED)
