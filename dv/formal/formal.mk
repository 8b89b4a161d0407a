# Sorting network proofs over all 0-1 inputs
SORT_PROOFS := mfb_oem_sort32 mfb_bitonic_sort4 mfb_bitonic_sort16 mfb_bitonic_merge4 mfb_bitonic_merge16

.PHONY: formal-sort
formal-sort:
	$(call run_checks,$(addprefix formal-,$(SORT_PROOFS)))

# Ring-buffer controller proofs and their cover jobs
VRB_PROOFS := mfb_vrb_trig_items mfb_vrb_trig_order mfb_vrb_trig_cover mfb_vrb_rd_items mfb_vrb_rd_items_cover \
  mfb_vrb_rd_reuse mfb_vrb_rd_reuse_cover mfb_vrb_dump_frame mfb_vrb_dump_cover mfb_vrb_wr_ring mfb_vrb_wr_tag \
  mfb_vrb_wr_tag_induct mfb_vrb_regs_count

.PHONY: formal-vrb
formal-vrb:
	$(call run_checks,$(addprefix formal-,$(VRB_PROOFS)))
