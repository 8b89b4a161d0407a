// Voltage ring-buffer controller, top level
module mfb_vrb #(
    parameter AXI_ID_W = 4
) (
    input wire clk,
    input wire rst_n,

    // voltage packets in
    input  wire [127:0] s_axis_volt_tdata,
    input  wire         s_axis_volt_tuser,
    input  wire         s_axis_volt_tvalid,
    output wire         s_axis_volt_tready,

    // triggers in
    input  wire [63:0] s_axis_trig_tdata,
    input  wire        s_axis_trig_tlast,
    input  wire        s_axis_trig_tvalid,
    output wire        s_axis_trig_tready,

    // dumps out
    output wire [127:0] m_axis_dump_tdata,
    output wire [  1:0] m_axis_dump_tuser,
    output wire         m_axis_dump_tlast,
    output wire         m_axis_dump_tvalid,
    input  wire         m_axis_dump_tready,

    // ring memory
    output wire [AXI_ID_W-1:0] m_axi_awid,
    output wire [        63:0] m_axi_awaddr,
    output wire [         7:0] m_axi_awlen,
    output wire [         2:0] m_axi_awsize,
    output wire [         1:0] m_axi_awburst,
    output wire                m_axi_awvalid,
    input  wire                m_axi_awready,
    output wire [       127:0] m_axi_wdata,
    output wire [        15:0] m_axi_wstrb,
    output wire                m_axi_wlast,
    output wire                m_axi_wvalid,
    input  wire                m_axi_wready,
    input  wire [AXI_ID_W-1:0] m_axi_bid,
    input  wire [         1:0] m_axi_bresp,
    input  wire                m_axi_bvalid,
    output wire                m_axi_bready,
    output wire [AXI_ID_W-1:0] m_axi_arid,
    output wire [        63:0] m_axi_araddr,
    output wire [         7:0] m_axi_arlen,
    output wire [         2:0] m_axi_arsize,
    output wire [         1:0] m_axi_arburst,
    output wire                m_axi_arvalid,
    input  wire                m_axi_arready,
    input  wire [AXI_ID_W-1:0] m_axi_rid,
    input  wire [       127:0] m_axi_rdata,
    input  wire [         1:0] m_axi_rresp,
    input  wire                m_axi_rlast,
    input  wire                m_axi_rvalid,
    output wire                m_axi_rready,

    // registers
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output wire irq
);

  `include "mfb_vrb_defs.vh"

  localparam FW = VRB_FRAME_W;
  localparam RW = VRB_RESTARTS_W;
  localparam BW = VRB_BEAM_W;
  localparam CW = VRB_CHANNEL_W;

  // reset
  wire core_rst_n;

  // configuration from the registers
  wire regs_enable;
  wire regs_start;
  wire [VRB_EPOCH_W-1:0] regs_epoch;
  wire [VRB_F_W-1:0] regs_f;
  wire [VRB_AXI_ADDR_W-1:0] regs_data_base;
  wire [VRB_AXI_ADDR_W-1:0] regs_tag_base;
  wire [VRB_RATIO_W-1:0] regs_ratio;
  wire [VRB_INDEX_W-1:0] regs_offset;
  wire [VRB_PRE_W-1:0] regs_pre;
  wire [VRB_PRE_W-1:0] regs_post;
  wire [VRB_WAIT_W-1:0] regs_wait_limit;
  wire regs_delay_we;
  wire regs_delay_re;
  wire [CW-1:0] regs_delay_addr;
  wire [VRB_DELAY_W-1:0] regs_delay_wdata;

  // packet intake
  wire [VRB_BEAMS-1:0] in_beam_live;
  wire [VRB_BEAMS*FW-1:0] in_beam_newest;
  wire [VRB_BEAMS*FW-1:0] in_beam_closed;
  wire [VRB_BEAMS*FW-1:0] in_beam_start;
  wire [VRB_BEAMS*RW-1:0] in_beam_restarts;
  wire [VRB_BEAMS*FW-1:0] in_beam_prev;
  wire [VRB_BEAMS-1:0] in_beam_span;
  wire [VRB_BEAMS-1:0] in_hdr_fresh;
  wire in_acc_valid;
  wire [BW-1:0] in_acc_beam;
  wire in_acc_fresh;
  wire [1:0] in_acc_shift;
  wire in_acc_keep;
  wire in_acc_class;
  wire in_drop_valid;
  wire [BW-1:0] in_drop_beam;
  wire in_drop_class;
  wire in_pkt_valid;
  wire [BW-1:0] in_pkt_beam;
  wire [CW-1:0] in_pkt_channel;
  wire [FW-1:0] in_pkt_frame;
  wire [RW-1:0] in_pkt_restarts;
  wire in_pkt_class;
  wire in_pkt_span;
  wire in_beat_valid;
  wire [VRB_AXI_DATA_W-1:0] in_beat_data;
  wire in_beat_last;
  wire [1:0] in_cnt_framing;
  wire in_cnt_room;
  wire in_cnt_late;
  wire in_cnt_gap;
  wire in_cnt_idle;
  wire in_busy;

  // ring writer
  wire wr_pkt_ready;
  wire wr_beat_ready;
  wire [VRB_BEAMS-1:0] wr_beam_landed_valid;
  wire [VRB_BEAMS*FW-1:0] wr_beam_landed;
  wire wr_cnt_pkt;
  wire wr_cnt_err;
  wire wr_busy;

  // triggers and windows
  wire [VRB_DELAY_W-1:0] trig_delay_rdata;
  wire trig_win_valid;
  wire trig_win_start;
  wire [2*VRB_INDEX_W-1:0] trig_win_words;
  wire [VRB_INDEX_W-1:0] trig_win_ref;
  wire [BW-1:0] trig_win_beam;
  wire [CW-1:0] trig_win_channel;
  wire [FW-1:0] trig_win_frame;
  wire [VRB_COUNT_W-1:0] trig_win_frames;
  wire trig_win_cut;
  wire trig_win_last;
  wire trig_busy;
  wire trig_cnt_queued;
  wire trig_cnt_drop;

  // reader
  wire rd_win_ready;
  wire rd_item_valid;
  wire [1:0] rd_item_kind;
  wire [VRB_AXI_DATA_W-1:0] rd_item_data;
  wire [VRB_INDEX_W-1:0] rd_item_ref;
  wire [VRB_INDEX_W-1:0] rd_item_index;
  wire [CW-1:0] rd_item_channel;
  wire [BW-1:0] rd_item_beam;
  wire [VRB_STATE_W-1:0] rd_item_state;
  wire rd_item_cut;
  wire rd_busy;
  wire rd_waiting;
  wire rd_cnt_rd_err;

  // dump stream
  wire dump_item_ready;
  wire dump_busy;
  wire dump_cnt_dump;
  wire dump_cnt_cut;
  wire dump_cnt_state_valid;
  wire [VRB_STATE_W-1:0] dump_cnt_state;

  mfb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(core_rst_n)
  );

  mfb_vrb_in u_in (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .s_axis_volt_tdata (s_axis_volt_tdata),
      .s_axis_volt_tuser (s_axis_volt_tuser),
      .s_axis_volt_tvalid(s_axis_volt_tvalid),
      .s_axis_volt_tready(s_axis_volt_tready),
      .regs_enable       (regs_enable),
      .regs_start        (regs_start),
      .in_beam_live      (in_beam_live),
      .in_beam_newest    (in_beam_newest),
      .in_beam_closed    (in_beam_closed),
      .in_beam_start     (in_beam_start),
      .in_beam_restarts  (in_beam_restarts),
      .in_beam_prev      (in_beam_prev),
      .in_beam_span      (in_beam_span),
      .in_hdr_fresh      (in_hdr_fresh),
      .in_acc_valid      (in_acc_valid),
      .in_acc_beam       (in_acc_beam),
      .in_acc_fresh      (in_acc_fresh),
      .in_acc_shift      (in_acc_shift),
      .in_acc_keep       (in_acc_keep),
      .in_acc_class      (in_acc_class),
      .in_drop_valid     (in_drop_valid),
      .in_drop_beam      (in_drop_beam),
      .in_drop_class     (in_drop_class),
      .in_pkt_valid      (in_pkt_valid),
      .wr_pkt_ready      (wr_pkt_ready),
      .in_pkt_beam       (in_pkt_beam),
      .in_pkt_channel    (in_pkt_channel),
      .in_pkt_frame      (in_pkt_frame),
      .in_pkt_restarts   (in_pkt_restarts),
      .in_pkt_class      (in_pkt_class),
      .in_pkt_span       (in_pkt_span),
      .in_beat_valid     (in_beat_valid),
      .wr_beat_ready     (wr_beat_ready),
      .in_beat_data      (in_beat_data),
      .in_beat_last      (in_beat_last),
      .in_cnt_framing    (in_cnt_framing),
      .in_cnt_room       (in_cnt_room),
      .in_cnt_late       (in_cnt_late),
      .in_cnt_gap        (in_cnt_gap),
      .in_cnt_idle       (in_cnt_idle),
      .in_busy           (in_busy)
  );

  mfb_vrb_wr #(
      .AXI_ID_W(AXI_ID_W)
  ) u_wr (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .regs_epoch          (regs_epoch),
      .regs_f              (regs_f),
      .regs_data_base      (regs_data_base),
      .regs_tag_base       (regs_tag_base),
      .in_beam_live        (in_beam_live),
      .in_beam_newest      (in_beam_newest),
      .in_beam_closed      (in_beam_closed),
      .in_beam_restarts    (in_beam_restarts),
      .in_beam_prev        (in_beam_prev),
      .in_beam_span        (in_beam_span),
      .in_hdr_fresh        (in_hdr_fresh),
      .in_acc_valid        (in_acc_valid),
      .in_acc_beam         (in_acc_beam),
      .in_acc_fresh        (in_acc_fresh),
      .in_acc_shift        (in_acc_shift),
      .in_acc_keep         (in_acc_keep),
      .in_acc_class        (in_acc_class),
      .in_drop_valid       (in_drop_valid),
      .in_drop_beam        (in_drop_beam),
      .in_drop_class       (in_drop_class),
      .in_pkt_valid        (in_pkt_valid),
      .wr_pkt_ready        (wr_pkt_ready),
      .in_pkt_beam         (in_pkt_beam),
      .in_pkt_channel      (in_pkt_channel),
      .in_pkt_frame        (in_pkt_frame),
      .in_pkt_restarts     (in_pkt_restarts),
      .in_pkt_class        (in_pkt_class),
      .in_pkt_span         (in_pkt_span),
      .in_beat_valid       (in_beat_valid),
      .wr_beat_ready       (wr_beat_ready),
      .in_beat_data        (in_beat_data),
      .in_beat_last        (in_beat_last),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .wr_beam_landed_valid(wr_beam_landed_valid),
      .wr_beam_landed      (wr_beam_landed),
      .wr_cnt_pkt          (wr_cnt_pkt),
      .wr_cnt_err          (wr_cnt_err),
      .wr_busy             (wr_busy)
  );

  mfb_vrb_trig u_trig (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .s_axis_trig_tdata (s_axis_trig_tdata),
      .s_axis_trig_tlast (s_axis_trig_tlast),
      .s_axis_trig_tvalid(s_axis_trig_tvalid),
      .s_axis_trig_tready(s_axis_trig_tready),
      .regs_enable       (regs_enable),
      .regs_ratio        (regs_ratio),
      .regs_offset       (regs_offset),
      .regs_pre          (regs_pre),
      .regs_post         (regs_post),
      .regs_delay_we     (regs_delay_we),
      .regs_delay_re     (regs_delay_re),
      .regs_delay_addr   (regs_delay_addr),
      .regs_delay_wdata  (regs_delay_wdata),
      .trig_delay_rdata  (trig_delay_rdata),
      .trig_win_valid    (trig_win_valid),
      .rd_win_ready      (rd_win_ready),
      .trig_win_start    (trig_win_start),
      .trig_win_words    (trig_win_words),
      .trig_win_ref      (trig_win_ref),
      .trig_win_beam     (trig_win_beam),
      .trig_win_channel  (trig_win_channel),
      .trig_win_frame    (trig_win_frame),
      .trig_win_frames   (trig_win_frames),
      .trig_win_cut      (trig_win_cut),
      .trig_win_last     (trig_win_last),
      .trig_busy         (trig_busy),
      .trig_cnt_queued   (trig_cnt_queued),
      .trig_cnt_drop     (trig_cnt_drop)
  );

  mfb_vrb_rd #(
      .AXI_ID_W(AXI_ID_W)
  ) u_rd (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .regs_enable         (regs_enable),
      .regs_epoch          (regs_epoch),
      .regs_f              (regs_f),
      .regs_data_base      (regs_data_base),
      .regs_tag_base       (regs_tag_base),
      .regs_wait_limit     (regs_wait_limit),
      .in_beam_live        (in_beam_live),
      .in_beam_newest      (in_beam_newest),
      .in_beam_start       (in_beam_start),
      .in_beam_restarts    (in_beam_restarts),
      .wr_beam_landed_valid(wr_beam_landed_valid),
      .wr_beam_landed      (wr_beam_landed),
      .trig_win_valid      (trig_win_valid),
      .rd_win_ready        (rd_win_ready),
      .trig_win_start      (trig_win_start),
      .trig_win_words      (trig_win_words),
      .trig_win_ref        (trig_win_ref),
      .trig_win_beam       (trig_win_beam),
      .trig_win_channel    (trig_win_channel),
      .trig_win_frame      (trig_win_frame),
      .trig_win_frames     (trig_win_frames),
      .trig_win_cut        (trig_win_cut),
      .trig_win_last       (trig_win_last),
      .rd_item_valid       (rd_item_valid),
      .dump_item_ready     (dump_item_ready),
      .rd_item_kind        (rd_item_kind),
      .rd_item_data        (rd_item_data),
      .rd_item_ref         (rd_item_ref),
      .rd_item_index       (rd_item_index),
      .rd_item_channel     (rd_item_channel),
      .rd_item_beam        (rd_item_beam),
      .rd_item_state       (rd_item_state),
      .rd_item_cut         (rd_item_cut),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .rd_busy             (rd_busy),
      .rd_waiting          (rd_waiting),
      .rd_cnt_rd_err       (rd_cnt_rd_err)
  );

  mfb_vrb_dump u_dump (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .rd_item_valid       (rd_item_valid),
      .dump_item_ready     (dump_item_ready),
      .rd_item_kind        (rd_item_kind),
      .rd_item_data        (rd_item_data),
      .rd_item_ref         (rd_item_ref),
      .rd_item_index       (rd_item_index),
      .rd_item_channel     (rd_item_channel),
      .rd_item_beam        (rd_item_beam),
      .rd_item_state       (rd_item_state),
      .rd_item_cut         (rd_item_cut),
      .m_axis_dump_tdata   (m_axis_dump_tdata),
      .m_axis_dump_tuser   (m_axis_dump_tuser),
      .m_axis_dump_tlast   (m_axis_dump_tlast),
      .m_axis_dump_tvalid  (m_axis_dump_tvalid),
      .m_axis_dump_tready  (m_axis_dump_tready),
      .dump_busy           (dump_busy),
      .dump_cnt_dump       (dump_cnt_dump),
      .dump_cnt_cut        (dump_cnt_cut),
      .dump_cnt_state_valid(dump_cnt_state_valid),
      .dump_cnt_state      (dump_cnt_state)
  );

  mfb_vrb_regs u_regs (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (irq),
      .regs_enable         (regs_enable),
      .regs_start          (regs_start),
      .regs_epoch          (regs_epoch),
      .regs_f              (regs_f),
      .regs_data_base      (regs_data_base),
      .regs_tag_base       (regs_tag_base),
      .regs_ratio          (regs_ratio),
      .regs_offset         (regs_offset),
      .regs_pre            (regs_pre),
      .regs_post           (regs_post),
      .regs_wait_limit     (regs_wait_limit),
      .regs_delay_we       (regs_delay_we),
      .regs_delay_re       (regs_delay_re),
      .regs_delay_addr     (regs_delay_addr),
      .regs_delay_wdata    (regs_delay_wdata),
      .trig_delay_rdata    (trig_delay_rdata),
      .in_busy             (in_busy),
      .wr_busy             (wr_busy),
      .trig_busy           (trig_busy),
      .rd_busy             (rd_busy),
      .rd_waiting          (rd_waiting),
      .dump_busy           (dump_busy),
      .in_cnt_framing      (in_cnt_framing),
      .in_cnt_room         (in_cnt_room),
      .in_cnt_late         (in_cnt_late),
      .in_cnt_gap          (in_cnt_gap),
      .in_cnt_idle         (in_cnt_idle),
      .wr_cnt_pkt          (wr_cnt_pkt),
      .wr_cnt_err          (wr_cnt_err),
      .trig_cnt_queued     (trig_cnt_queued),
      .trig_cnt_drop       (trig_cnt_drop),
      .rd_cnt_rd_err       (rd_cnt_rd_err),
      .dump_cnt_dump       (dump_cnt_dump),
      .dump_cnt_cut        (dump_cnt_cut),
      .dump_cnt_state_valid(dump_cnt_state_valid),
      .dump_cnt_state      (dump_cnt_state)
  );

endmodule
