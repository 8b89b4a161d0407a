// Checkers of the sorting networks, on every instance
bind mfb_oem_sort32 mfb_oem_sort32_checker #(
    .KEY_WIDTH (KEY_WIDTH),
    .TAG_WIDTH (TAG_WIDTH),
    .KEY_SIGNED(KEY_SIGNED)
) u_oem_sort32_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .sort_in_valid (sort_in_valid),
    .sort_in_data  (sort_in_data),
    .sort_out_valid(sort_out_valid),
    .sort_out_data (sort_out_data)
);

bind mfb_bitonic_sort mfb_bitonic_sort_checker #(
    .COUNT    (COUNT),
    .KEY_WIDTH(KEY_WIDTH),
    .TAG_WIDTH(TAG_WIDTH)
) u_bitonic_sort_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .sort_in_valid (sort_in_valid),
    .sort_in_data  (sort_in_data),
    .sort_out_valid(sort_out_valid),
    .sort_out_data (sort_out_data)
);

bind mfb_bitonic_merge mfb_bitonic_merge_checker #(
    .COUNT    (COUNT),
    .KEY_WIDTH(KEY_WIDTH),
    .TAG_WIDTH(TAG_WIDTH)
) u_bitonic_merge_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .merge_in_valid (merge_in_valid),
    .merge_in_kept  (merge_in_kept),
    .merge_in_new   (merge_in_new),
    .merge_out_valid(merge_out_valid),
    .merge_out_data (merge_out_data)
);
