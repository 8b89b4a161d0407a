// Moves an entry's frontier extents to a given current trial
module mfb_clus_align (
    align_trial,
    align_in_entry,
    align_out_entry
);

  `include "mfb_defs.vh"
  `include "mfb_clus_entry.vh"

  input wire [MFB_TRIAL_W-1:0] align_trial;
  input wire [MFB_ENTRY_W-1:0] align_in_entry;
  output reg [MFB_ENTRY_W-1:0] align_out_entry;

  localparam TW = MFB_CLUS_TIME_W;

  wire [MFB_TRIAL_W-1:0] front = align_in_entry[MFB_ENTRY_FRONT_LSB+:MFB_TRIAL_W];
  wire now_valid = align_in_entry[MFB_ENTRY_NOW_VALID_BIT];
  wire front_same = (front == align_trial);
  wire front_below = ({1'b0, front} + 1'b1 == {1'b0, align_trial});

  // Members two or more trials back no longer count for the time test
  always @(*) begin
    align_out_entry = align_in_entry;
    align_out_entry[MFB_ENTRY_FRONT_LSB+:MFB_TRIAL_W] = align_trial;
    if (!(now_valid && front_same)) begin
      align_out_entry[MFB_ENTRY_NOW_VALID_BIT]   = 1'b0;
      align_out_entry[MFB_ENTRY_PREV_VALID_BIT]  = now_valid && front_below;
      align_out_entry[MFB_ENTRY_PREV_LO_LSB+:TW] = align_in_entry[MFB_ENTRY_NOW_LO_LSB+:TW];
      align_out_entry[MFB_ENTRY_PREV_HI_LSB+:TW] = align_in_entry[MFB_ENTRY_NOW_HI_LSB+:TW];
    end
  end

endmodule
