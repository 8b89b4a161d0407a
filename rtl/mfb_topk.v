// Top-K list builder
//
// Closed clusters of a block set are written into a record store and collected in groups of K.
// Each full group is sorted by the K-input bitonic sorter and merged with the kept list by the
// top-half bitonic merger, and only the S/N, a closing rank and the store slot travel through the
// folded networks. The list header template from the clustering closes the set: the partial group
// is padded and merged, and the header and the kept records go out in order.
module mfb_topk (
    clk,
    rst_n,
    clus_out_valid,
    clus_out_ready,
    clus_out_rec,
    clus_out_end,
    topk_lst_valid,
    topk_lst_ready,
    topk_lst_rec,
    topk_lst_first,
    topk_lst_last,
    topk_cnt_discard,
    topk_idle
);

  `include "mfb_defs.vh"

  localparam K = MFB_TOPK;
  localparam SLOTS = 2 * K;
  localparam TAG_W = $clog2(SLOTS);
  localparam POS_W = $clog2(K);
  localparam RANK_W = POS_W + 1;
  localparam KEY_W = 1 + MFB_SNR_W + RANK_W;
  localparam ELEM_W = KEY_W + TAG_W;
  localparam ENTRY_W = MFB_SNR_W + TAG_W;
  localparam KEPT_W = 1 + ENTRY_W;
  localparam COUNT_W = $clog2(K) + 1;
  localparam DISCARD_W = 16;

  localparam [2:0] ST_COLLECT = 3'd0;
  localparam [2:0] ST_LAUNCH = 3'd1;
  localparam [2:0] ST_MERGE = 3'd2;
  localparam [2:0] ST_HEAD = 3'd3;
  localparam [2:0] ST_READ = 3'd4;
  localparam [2:0] ST_SEND = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  input wire clk;
  input wire rst_n;

  input wire clus_out_valid;
  output wire clus_out_ready;
  input wire [MFB_REC_W-1:0] clus_out_rec;
  input wire clus_out_end;

  output reg topk_lst_valid;
  input wire topk_lst_ready;
  output reg [MFB_REC_W-1:0] topk_lst_rec;
  output reg topk_lst_first;
  output reg topk_lst_last;
  output reg [5:0] topk_cnt_discard;
  output wire topk_idle;

  integer elem;

  reg [2:0] topk_state;
  reg topk_launch;
  reg topk_final;
  // The count and discard fields of the template are replaced
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MFB_REC_W-1:0] topk_header;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DISCARD_W-1:0] topk_discarded;

  // Collected group and kept list, S/N with the sign bit inverted above the store slot
  reg [COUNT_W-1:0] group_count;
  reg [K*ENTRY_W-1:0] group_set;
  reg [K-1:0] group_valid;
  reg [SLOTS-1:0] group_used;
  reg [K*KEPT_W-1:0] kept_set;
  reg [COUNT_W-1:0] kept_count;
  reg [COUNT_W-1:0] send_index;

  wire [MFB_SNR_W-1:0] rec_snr = clus_out_rec[MFB_CR_SNR_LSB+:MFB_SNR_W];
  wire [MFB_SNR_W-1:0] rec_order = {~rec_snr[MFB_SNR_W-1], rec_snr[MFB_SNR_W-2:0]};

  // Free store slot, lowest first
  reg [SLOTS-1:0] kept_used;
  reg [TAG_W-1:0] free_slot;

  always @(*) begin
    kept_used = {SLOTS{1'b0}};
    for (elem = 0; elem < K; elem = elem + 1) begin
      if (kept_set[elem*KEPT_W+KEPT_W-1]) begin
        kept_used[kept_set[elem*KEPT_W+:TAG_W]] = 1'b1;
      end
    end
  end

  always @(*) begin
    free_slot = {TAG_W{1'b0}};
    for (elem = SLOTS - 1; elem >= 0; elem = elem - 1) begin
      if (!kept_used[elem] && !group_used[elem]) begin
        free_slot = elem[TAG_W-1:0];
      end
    end
  end

  // Input is refused in reset and in the clock that leaves it
  reg topk_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      topk_run <= 1'b0;
    end else begin
      topk_run <= 1'b1;
    end
  end

  assign clus_out_ready = topk_run && (topk_state == ST_COLLECT);
  wire take_record = clus_out_valid && clus_out_ready && !clus_out_end;
  wire take_end = clus_out_valid && clus_out_ready && clus_out_end;

  // Networks
  wire [K*ELEM_W-1:0] launch_set;
  wire [K*ELEM_W-1:0] kept_keys;
  wire sort_out_valid;
  wire [K*ELEM_W-1:0] sort_out_data;
  wire merge_out_valid;
  wire [K*ELEM_W-1:0] merge_out_data;
  wire [K*KEPT_W-1:0] merge_kept;

  // The rank below the S/N breaks ties by closing order. Every kept cluster closed before the
  // group, and the kept list and the group are each in closing order among equal S/N, so the
  // kept position with the top bit set and the group position with it clear rank every cluster
  // uniquely. Entries not yet written since the last merge are padding, with the valid bit clear.
  genvar pos;
  generate
    for (pos = 0; pos < K; pos = pos + 1) begin : g_rank
      localparam integer POS_RANK = K - 1 - pos;
      wire [ENTRY_W-1:0] fresh = group_set[pos*ENTRY_W+:ENTRY_W];
      wire [ KEPT_W-1:0] kept = kept_set[pos*KEPT_W+:KEPT_W];
      // The rank is dropped here and rebuilt from the kept position at the next merge
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ ELEM_W-1:0] merged = merge_out_data[pos*ELEM_W+:ELEM_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign launch_set[pos*ELEM_W+:ELEM_W] = {
        group_valid[pos], fresh[ENTRY_W-1-:MFB_SNR_W], 1'b0, POS_RANK[POS_W-1:0], fresh[TAG_W-1:0]
      };
      assign kept_keys[pos*ELEM_W+:ELEM_W] = {
        kept[KEPT_W-1-:1+MFB_SNR_W], 1'b1, POS_RANK[POS_W-1:0], kept[TAG_W-1:0]
      };
      assign merge_kept[pos*KEPT_W+:KEPT_W] = {merged[ELEM_W-1-:1+MFB_SNR_W], merged[TAG_W-1:0]};
    end
  endgenerate

  mfb_bitonic_sort #(
      .COUNT    (K),
      .KEY_WIDTH(KEY_W),
      .TAG_WIDTH(TAG_W)
  ) u_sort (
      .clk           (clk),
      .rst_n         (rst_n),
      .sort_in_valid (topk_launch),
      .sort_in_data  (launch_set),
      .sort_out_valid(sort_out_valid),
      .sort_out_data (sort_out_data)
  );

  mfb_bitonic_merge #(
      .COUNT    (K),
      .KEY_WIDTH(KEY_W),
      .TAG_WIDTH(TAG_W)
  ) u_merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .merge_in_valid (sort_out_valid),
      .merge_in_kept  (kept_keys),
      .merge_in_new   (sort_out_data),
      .merge_out_valid(merge_out_valid),
      .merge_out_data (merge_out_data)
  );

  // Entries kept by the merge, and those it dropped
  reg [COUNT_W-1:0] merge_count;

  always @(*) begin
    merge_count = {COUNT_W{1'b0}};
    for (elem = 0; elem < K; elem = elem + 1) begin
      merge_count = merge_count + merge_out_data[elem*ELEM_W+ELEM_W-1];
    end
  end

  wire [COUNT_W:0] merge_offered = kept_count + group_count;
  wire [COUNT_W:0] merge_dropped = merge_offered - merge_count;
  wire [DISCARD_W:0] discard_sum = {1'b0, topk_discarded} +
      {{(DISCARD_W - COUNT_W) {1'b0}}, merge_dropped};

  // Store slot of the next record to send
  reg [TAG_W-1:0] send_slot;

  always @(*) begin
    send_slot = {TAG_W{1'b0}};
    for (elem = 0; elem < K; elem = elem + 1) begin
      if (send_index == elem[COUNT_W-1:0]) begin
        send_slot = kept_set[elem*KEPT_W+:TAG_W];
      end
    end
  end

  // Record store
  wire [MFB_REC_W-1:0] store_rdata;

  mfb_ram_1r1w #(
      .WIDTH (MFB_REC_W),
      .DEPTH (SLOTS),
      .ADDR_W(TAG_W)
  ) u_store (
      .clk      (clk),
      .ram_we   (take_record),
      .ram_waddr(free_slot),
      .ram_wdata(clus_out_rec),
      .ram_re   (topk_state == ST_READ),
      .ram_raddr(send_slot),
      .ram_rdata(store_rdata)
  );

  // List header with the count and discard fields filled
  wire [MFB_REC_W-1:0] header_out;

  assign header_out[MFB_LH_COUNT_LSB+:8] = {{(8 - COUNT_W) {1'b0}}, kept_count};
  assign header_out[MFB_LH_DISCARD_LSB+:DISCARD_W] = topk_discarded;
  assign header_out[MFB_LH_COUNT_LSB-1:0] = topk_header[MFB_LH_COUNT_LSB-1:0];
  assign header_out[MFB_LH_DISCARD_LSB-1:MFB_LH_COUNT_LSB+8] =
      topk_header[MFB_LH_DISCARD_LSB-1:MFB_LH_COUNT_LSB+8];
  assign header_out[MFB_REC_W-1:MFB_LH_DISCARD_LSB+DISCARD_W] =
      topk_header[MFB_REC_W-1:MFB_LH_DISCARD_LSB+DISCARD_W];

  wire out_free = !topk_lst_valid || topk_lst_ready;

  // The launch state is decoded into a flop of its own, because its decode drove the select of
  // every element of the sorter's input and missed the clock in the large build.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      topk_launch <= 1'b0;
    end else begin
      topk_launch <= (take_record && (group_count == K - 1)) || take_end;
    end
  end

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      topk_state <= ST_COLLECT;
      topk_final <= 1'b0;
      topk_discarded <= {DISCARD_W{1'b0}};
      group_count <= {COUNT_W{1'b0}};
      group_used <= {SLOTS{1'b0}};
      group_valid <= {K{1'b0}};
      kept_set <= {K * KEPT_W{1'b0}};
      kept_count <= {COUNT_W{1'b0}};
      send_index <= {COUNT_W{1'b0}};
      topk_lst_valid <= 1'b0;
      topk_lst_first <= 1'b0;
      topk_lst_last <= 1'b0;
      topk_cnt_discard <= 6'd0;
    end else begin
      topk_cnt_discard <= 6'd0;
      if (topk_lst_valid && topk_lst_ready) begin
        topk_lst_valid <= 1'b0;
      end

      case (topk_state)
        ST_COLLECT: begin
          if (take_record) begin
            group_count <= group_count + 1'b1;
            group_used[free_slot] <= 1'b1;
            group_valid[group_count[COUNT_W-2:0]] <= 1'b1;
            if (group_count == K - 1) begin
              topk_state <= ST_LAUNCH;
            end
          end
          if (take_end) begin
            topk_final <= 1'b1;
            topk_state <= ST_LAUNCH;
          end
        end

        ST_LAUNCH: topk_state <= ST_MERGE;

        ST_MERGE: begin
          if (merge_out_valid) begin
            kept_set <= merge_kept;
            kept_count <= merge_count;
            group_count <= {COUNT_W{1'b0}};
            group_used <= {SLOTS{1'b0}};
            group_valid <= {K{1'b0}};
            topk_cnt_discard <= {{(5 - COUNT_W) {1'b0}}, merge_dropped};
            topk_discarded <= discard_sum[DISCARD_W] ? {DISCARD_W{1'b1}} : discard_sum[DISCARD_W-1:0];
            topk_state <= topk_final ? ST_HEAD : ST_COLLECT;
          end
        end

        ST_HEAD: begin
          if (out_free) begin
            topk_lst_valid <= 1'b1;
            topk_lst_first <= 1'b1;
            topk_lst_last <= (kept_count == 0);
            send_index <= {COUNT_W{1'b0}};
            topk_state <= (kept_count == 0) ? ST_DONE : ST_READ;
          end
        end

        ST_READ: topk_state <= ST_SEND;

        ST_SEND: begin
          if (out_free) begin
            topk_lst_valid <= 1'b1;
            topk_lst_first <= 1'b0;
            topk_lst_last <= (send_index == kept_count - 1'b1);
            send_index <= send_index + 1'b1;
            topk_state <= (send_index == kept_count - 1'b1) ? ST_DONE : ST_READ;
          end
        end

        ST_DONE: begin
          if (out_free) begin
            topk_final <= 1'b0;
            topk_discarded <= {DISCARD_W{1'b0}};
            kept_set <= {K * KEPT_W{1'b0}};
            kept_count <= {COUNT_W{1'b0}};
            topk_state <= ST_COLLECT;
          end
        end

        default: topk_state <= ST_COLLECT;
      endcase
    end
  end

  // Datapath registers
  always @(posedge clk) begin
    if (take_record) begin
      group_set[group_count*ENTRY_W+:ENTRY_W] <= {rec_order, free_slot};
    end
    if (take_end) begin
      topk_header <= clus_out_rec;
    end
    if (topk_state == ST_HEAD && out_free) begin
      topk_lst_rec <= header_out;
    end
    if (topk_state == ST_SEND && out_free) begin
      topk_lst_rec <= store_rdata;
    end
  end

  // Clusters already closed into the open set do not count against idle. Only the set's header
  // template can send them on, and at a disable that comes from the flush, which waits for idle.
  assign topk_idle = (topk_state == ST_COLLECT) && !topk_lst_valid;

endmodule
