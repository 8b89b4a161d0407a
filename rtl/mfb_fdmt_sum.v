// Second stage of the FDMT front end. The scheduler picks the oldest block whose windows are all
// written through, the fetch engine reads each sub-band's row windows into its double-buffered
// cache ahead of use, and the trial sequencer and adder sum the sub-bands for every active trial,
// one output sample a clock while the output takes them. Every output port is driven by a flop.
module mfb_fdmt_sum #(
    parameter AXI_ID_W = 4
) (
    clk,
    rst_n,
    regs_enable,
    regs_beams,
    regs_trials,
    regs_offset,
    regs_shift,
    regs_base,
    plan_we,
    plan_table,
    plan_entry,
    plan_data,
    in_new_valid,
    in_new_beam,
    in_new_index,
    in_new_restart,
    in_swap_valid,
    in_swap_index,
    turn_wt_valid,
    turn_wt_beam,
    turn_wt_index,
    turn_restart_valid,
    turn_restart_beam,
    turn_restart_index,
    turn_restart_lower,
    turn_lost_valid,
    turn_lost_beam,
    turn_lost_first,
    turn_lost_last,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    sum_valid,
    sum_ready,
    sum_sample,
    sum_first,
    sum_last,
    sum_beam,
    sum_trial,
    sum_index,
    sum_restart,
    sum_cnt_sets,
    sum_cnt_drop_restart,
    sum_cnt_drop_swap,
    sum_cnt_drop_overtake,
    sum_cnt_drop_error,
    sum_cnt_drop_disable,
    sum_cnt_saturate,
    sum_cnt_plan_err,
    sum_cnt_rerr,
    sum_idle
);

  `include "mfb_fdmt_defs.vh"

  localparam S = FDMT_SUBBANDS;
  localparam SW = FDMT_SUBBAND_W;
  localparam BUFS = 2 * S;
  localparam BW = FDMT_BEAM_W;
  localparam IW = FDMT_INDEX_W;
  localparam QW = FDMT_Q16_W;
  localparam NW = FDMT_NROWS_W;
  localparam CW = FDMT_CACHE_W;
  localparam AW = $clog2(FDMT_CACHE_BEATS);
  localparam DW = FDMT_ACTIVE_TRIALS_W;
  localparam TW = FDMT_BLOCK_W;
  localparam OFFSET_W = FDMT_TRIAL_W + 1;
  localparam POSW = ((TW > OFFSET_W) ? TW : OFFSET_W) + 1;
  localparam WBW = POSW - 3;

  input wire clk;
  input wire rst_n;

  input wire regs_enable;
  input wire [FDMT_ACTIVE_BEAMS_W-1:0] regs_beams;
  input wire [DW-1:0] regs_trials;
  input wire [FDMT_OFFSET_W-1:0] regs_offset;
  input wire [FDMT_SHIFT_W-1:0] regs_shift;
  input wire [63:0] regs_base;

  input wire plan_we;
  input wire [FDMT_TABLE_W-1:0] plan_table;
  input wire [FDMT_ENTRY_W-1:0] plan_entry;
  input wire [31:0] plan_data;

  input wire in_new_valid;
  input wire [BW-1:0] in_new_beam;
  input wire [IW-1:0] in_new_index;
  input wire in_new_restart;
  input wire in_swap_valid;
  input wire [IW-1:0] in_swap_index;

  input wire turn_wt_valid;
  input wire [BW-1:0] turn_wt_beam;
  input wire [IW-1:0] turn_wt_index;
  input wire turn_restart_valid;
  input wire [BW-1:0] turn_restart_beam;
  // The restart's index and kind come earlier with the admitted spectrum
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [IW-1:0] turn_restart_index;
  input wire turn_restart_lower;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire turn_lost_valid;
  input wire [BW-1:0] turn_lost_beam;
  input wire [IW-1:0] turn_lost_first;
  input wire [IW-1:0] turn_lost_last;

  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [FDMT_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [FDMT_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  output wire sum_valid;
  input wire sum_ready;
  output wire [FDMT_OUT_W-1:0] sum_sample;
  output wire sum_first;
  output wire sum_last;
  output wire [BW-1:0] sum_beam;
  output wire [FDMT_OH_TRIAL_W-1:0] sum_trial;
  output wire [IW-1:0] sum_index;
  output wire sum_restart;

  output wire sum_cnt_sets;
  output reg sum_cnt_drop_restart;
  output wire sum_cnt_drop_swap;
  output wire sum_cnt_drop_overtake;
  output reg sum_cnt_drop_error;
  output wire sum_cnt_drop_disable;
  output wire sum_cnt_saturate;
  output wire sum_cnt_plan_err;
  output wire sum_cnt_rerr;
  output reg sum_idle;

  // Plan tables
  wire [SW-1:0] ahead_subband;
  wire [QW-1:0] ahead_row_ratio;
  wire [QW-1:0] ahead_offset_ratio;
  wire [NW-1:0] ahead_rows;
  wire [15:0] ahead_base;
  wire [OFFSET_W-1:0] ahead_last_offset;
  wire [SW-1:0] trial_subband;
  wire [QW-1:0] trial_row_ratio;
  wire [QW-1:0] trial_offset_ratio;

  mfb_fdmt_sum_plan u_plan (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_trials       (regs_trials),
      .plan_we           (plan_we),
      .plan_table        (plan_table),
      .plan_entry        (plan_entry),
      .plan_data         (plan_data),
      .ahead_subband     (ahead_subband),
      .ahead_row_ratio   (ahead_row_ratio),
      .ahead_offset_ratio(ahead_offset_ratio),
      .ahead_rows        (ahead_rows),
      .ahead_base        (ahead_base),
      .ahead_last_offset (ahead_last_offset),
      .trial_subband     (trial_subband),
      .trial_row_ratio   (trial_row_ratio),
      .trial_offset_ratio(trial_offset_ratio)
  );

  // Block sets
  wire set_ready;
  wire set_go;
  wire [BW-1:0] set_beam;
  wire [IW-1:0] set_start;
  wire set_first;
  wire sched_abort;
  wire [BW-1:0] sched_abort_beam;
  wire [FDMT_BEAMS*IW-1:0] sched_newest;
  // The written-through indices are watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FDMT_BEAMS*(IW+1)-1:0] sched_written;
  /* verilator lint_on UNUSEDSIGNAL */
  wire sched_cnt_drop_restart;
  wire sched_cnt_drop_error;

  mfb_fdmt_sum_sched u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_enable           (regs_enable),
      .regs_beams            (regs_beams),
      .regs_trials           (regs_trials),
      .in_new_valid          (in_new_valid),
      .in_new_beam           (in_new_beam),
      .in_new_index          (in_new_index),
      .in_new_restart        (in_new_restart),
      .in_swap_valid         (in_swap_valid),
      .in_swap_index         (in_swap_index),
      .turn_wt_valid         (turn_wt_valid),
      .turn_wt_beam          (turn_wt_beam),
      .turn_wt_index         (turn_wt_index),
      .turn_restart_valid    (turn_restart_valid),
      .turn_restart_beam     (turn_restart_beam),
      .turn_lost_valid       (turn_lost_valid),
      .turn_lost_beam        (turn_lost_beam),
      .turn_lost_first       (turn_lost_first),
      .turn_lost_last        (turn_lost_last),
      .set_ready             (set_ready),
      .set_go                (set_go),
      .set_beam              (set_beam),
      .set_start             (set_start),
      .set_first             (set_first),
      .sched_abort           (sched_abort),
      .sched_abort_beam      (sched_abort_beam),
      .sched_newest          (sched_newest),
      .sched_written         (sched_written),
      .sched_cnt_drop_restart(sched_cnt_drop_restart),
      .sched_cnt_drop_swap   (sum_cnt_drop_swap),
      .sched_cnt_drop_error  (sched_cnt_drop_error)
  );

  // Windows
  wire fetch_stop;
  wire fetch_idle;
  wire fetch_idle_next;
  wire [BUFS-1:0] buf_release;
  wire buf_clear;
  wire [BUFS-1:0] buf_done;
  wire [BUFS-1:0] buf_error;
  wire [BUFS-1:0] buf_overtaken;
  wire [BUFS-1:0] buf_zero;
  wire [BUFS*WBW-1:0] buf_start;
  wire [BUFS*CW-1:0] buf_beats;
  wire [BUFS-1:0] cache_we;
  wire [AW-1:0] cache_addr;
  wire [FDMT_AXI_DATA_W-1:0] cache_wdata;

  mfb_fdmt_sum_fetch #(
      .AXI_ID_W(AXI_ID_W)
  ) u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_base         (regs_base),
      .regs_trials       (regs_trials),
      .set_go            (set_go),
      .set_beam          (set_beam),
      .set_start         (set_start),
      .fetch_stop        (fetch_stop),
      .beam_newest       (sched_newest),
      .ahead_subband     (ahead_subband),
      .ahead_row_ratio   (ahead_row_ratio),
      .ahead_offset_ratio(ahead_offset_ratio),
      .ahead_rows        (ahead_rows),
      .ahead_base        (ahead_base),
      .ahead_last_offset (ahead_last_offset),
      .buf_release       (buf_release),
      .buf_clear         (buf_clear),
      .buf_done          (buf_done),
      .buf_error         (buf_error),
      .buf_overtaken     (buf_overtaken),
      .buf_zero          (buf_zero),
      .buf_start         (buf_start),
      .buf_beats         (buf_beats),
      .cache_we          (cache_we),
      .cache_addr        (cache_addr),
      .cache_wdata       (cache_wdata),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .fetch_idle        (fetch_idle),
      .fetch_idle_next   (fetch_idle_next),
      .fetch_cnt_rerr    (sum_cnt_rerr)
  );

  // Trials
  wire read_valid;
  wire [S-1:0] read_buf;
  wire [S*AW-1:0] read_addr;
  wire [S*3-1:0] read_lane;
  wire [S-1:0] read_keep;
  wire read_first;
  wire read_last;
  wire [DW-1:0] read_trial;
  wire add_room;
  wire add_empty;
  wire add_empty_next;
  wire add_cut;
  wire trial_cut_next;
  wire [BW-1:0] blk_beam;
  wire [IW-1:0] blk_index;
  wire blk_restart;
  wire trial_active_next;
  wire trial_cnt_drop_restart;
  wire trial_cnt_drop_error;

  mfb_fdmt_sum_trial u_trial (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_enable            (regs_enable),
      .regs_trials            (regs_trials),
      .set_go                 (set_go),
      .set_beam               (set_beam),
      .set_start              (set_start),
      .set_first              (set_first),
      .set_ready              (set_ready),
      .sched_abort            (sched_abort),
      .sched_abort_beam       (sched_abort_beam),
      .trial_subband          (trial_subband),
      .trial_row_ratio        (trial_row_ratio),
      .trial_offset_ratio     (trial_offset_ratio),
      .buf_done               (buf_done),
      .buf_error              (buf_error),
      .buf_overtaken          (buf_overtaken),
      .buf_zero               (buf_zero),
      .buf_start              (buf_start),
      .buf_beats              (buf_beats),
      .buf_release            (buf_release),
      .buf_clear              (buf_clear),
      .fetch_stop             (fetch_stop),
      .fetch_idle             (fetch_idle),
      .read_valid             (read_valid),
      .read_buf               (read_buf),
      .read_addr              (read_addr),
      .read_lane              (read_lane),
      .read_keep              (read_keep),
      .read_first             (read_first),
      .read_last              (read_last),
      .read_trial             (read_trial),
      .add_room               (add_room),
      .add_empty              (add_empty),
      .add_cut                (add_cut),
      .trial_cut_next         (trial_cut_next),
      .blk_beam               (blk_beam),
      .blk_index              (blk_index),
      .blk_restart            (blk_restart),
      .trial_active_next      (trial_active_next),
      .trial_cnt_sets         (sum_cnt_sets),
      .trial_cnt_drop_restart (trial_cnt_drop_restart),
      .trial_cnt_drop_overtake(sum_cnt_drop_overtake),
      .trial_cnt_drop_error   (trial_cnt_drop_error),
      .trial_cnt_drop_disable (sum_cnt_drop_disable)
  );

  wire [S*FDMT_AXI_DATA_W-1:0] cache_rdata;

  mfb_fdmt_sum_cache u_cache (
      .clk        (clk),
      .cache_we   (cache_we),
      .cache_addr (cache_addr),
      .cache_wdata(cache_wdata),
      .read_valid (read_valid),
      .read_buf   (read_buf),
      .read_addr  (read_addr),
      .cache_rdata(cache_rdata)
  );

  // Samples out. Trials stay below 1,024, the width of the output header's field.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DW-1:0] add_trial;
  /* verilator lint_on UNUSEDSIGNAL */

  mfb_fdmt_sum_add u_add (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_offset     (regs_offset),
      .regs_shift      (regs_shift),
      .read_valid      (read_valid),
      .read_lane       (read_lane),
      .read_keep       (read_keep),
      .read_first      (read_first),
      .read_last       (read_last),
      .read_trial      (read_trial),
      .cache_rdata     (cache_rdata),
      .blk_beam        (blk_beam),
      .blk_index       (blk_index),
      .blk_restart     (blk_restart),
      .set_go          (set_go),
      .trial_cut_next  (trial_cut_next),
      .add_room        (add_room),
      .add_empty       (add_empty),
      .add_empty_next  (add_empty_next),
      .add_cut         (add_cut),
      .sum_valid       (sum_valid),
      .sum_ready       (sum_ready),
      .sum_sample      (sum_sample),
      .sum_first       (sum_first),
      .sum_last        (sum_last),
      .sum_beam        (sum_beam),
      .sum_trial       (add_trial),
      .sum_index       (sum_index),
      .sum_restart     (sum_restart),
      .add_cnt_saturate(sum_cnt_saturate),
      .add_cnt_plan_err(sum_cnt_plan_err)
  );

  assign sum_trial = add_trial[FDMT_OH_TRIAL_W-1:0];

  // Drops counted by the scheduler and by the sequencer in the same clock are sent one after the
  // other
  reg restart_owed;
  reg error_owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_cnt_drop_restart <= 1'b0;
      sum_cnt_drop_error <= 1'b0;
      restart_owed <= 1'b0;
      error_owed <= 1'b0;
    end else begin
      sum_cnt_drop_restart <= sched_cnt_drop_restart || trial_cnt_drop_restart || restart_owed;
      restart_owed <= (sched_cnt_drop_restart && trial_cnt_drop_restart) ||
          (restart_owed && (sched_cnt_drop_restart || trial_cnt_drop_restart));
      sum_cnt_drop_error <= sched_cnt_drop_error || trial_cnt_drop_error || error_owed;
      error_owed <= (sched_cnt_drop_error && trial_cnt_drop_error) ||
          (error_owed && (sched_cnt_drop_error || trial_cnt_drop_error));
    end
  end

  // Idle, from the units' next state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_idle <= 1'b1;
    end else begin
      sum_idle <= !trial_active_next && add_empty_next && fetch_idle_next;
    end
  end

endmodule
