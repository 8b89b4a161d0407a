# Sorting network proofs over all 0-1 inputs
SORT_PROOFS := mfb_oem_sort32 mfb_bitonic_sort4 mfb_bitonic_sort16 mfb_bitonic_merge4 mfb_bitonic_merge16

.PHONY: formal-sort
formal-sort:
	$(call run_checks,$(addprefix formal-,$(SORT_PROOFS)))

# Coincidence stage: list order in each mode, judgement after the completing passes, and the
# cover jobs that show both are reached
COIN_PROOFS := mfb_coin_order mfb_coin_order_off mfb_coin_judge mfb_coin_cover mfb_coin_forced

.PHONY: formal-coin
formal-coin:
	$(call run_checks,$(addprefix formal-,$(COIN_PROOFS)))

# Ring-buffer controller proofs and their cover jobs
VRB_PROOFS := mfb_vrb_trig_items mfb_vrb_trig_order mfb_vrb_trig_cover mfb_vrb_rd_items mfb_vrb_rd_items_cover \
  mfb_vrb_rd_reuse mfb_vrb_rd_reuse_cover mfb_vrb_dump_frame mfb_vrb_dump_cover mfb_vrb_wr_ring mfb_vrb_wr_tag \
  mfb_vrb_wr_tag_induct mfb_vrb_regs_count

.PHONY: formal-vrb
formal-vrb:
	$(call run_checks,$(addprefix formal-,$(VRB_PROOFS)))

# FDMT front end: read after write between the turn unit and the second stage, the cover jobs that
# show its reads are reached, and the ring guard
FDMT_PROOFS := mfb_fdmt_sum_raw mfb_fdmt_sum_raw_reads mfb_fdmt_sum_raw_kept mfb_fdmt_sum_raw_restart \
  mfb_fdmt_sum_guard

.PHONY: formal-fdmt
formal-fdmt:
	$(call run_checks,$(addprefix formal-,$(FDMT_PROOFS)))
