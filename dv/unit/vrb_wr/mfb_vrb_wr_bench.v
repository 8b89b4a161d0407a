// The write half of the ring-buffer controller, wired as in the top level
module mfb_vrb_wr_bench (
    clk,
    rst_n,
    s_axis_volt_tdata,
    s_axis_volt_tuser,
    s_axis_volt_tvalid,
    s_axis_volt_tready,
    regs_enable,
    regs_start,
    regs_epoch,
    regs_f,
    regs_data_base,
    regs_tag_base,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    in_beam_live,
    in_beam_newest,
    in_beam_start,
    in_beam_restarts,
    wr_beam_landed_valid,
    wr_beam_landed,
    in_cnt_framing,
    in_cnt_room,
    in_cnt_late,
    in_cnt_gap,
    in_cnt_idle,
    wr_cnt_pkt,
    wr_cnt_err,
    in_busy,
    wr_busy
);

  `include "mfb_vrb_defs.vh"

  localparam FW = VRB_FRAME_W;
  localparam BW = VRB_BEAM_W;
  localparam CW = VRB_CHANNEL_W;
  localparam RW = VRB_RESTARTS_W;

  input wire clk;
  input wire rst_n;
  input wire [127:0] s_axis_volt_tdata;
  input wire s_axis_volt_tuser;
  input wire s_axis_volt_tvalid;
  output wire s_axis_volt_tready;
  input wire regs_enable;
  input wire regs_start;
  input wire [VRB_EPOCH_W-1:0] regs_epoch;
  input wire [VRB_F_W-1:0] regs_f;
  input wire [63:0] regs_data_base;
  input wire [63:0] regs_tag_base;
  output wire [3:0] m_axi_awid;
  output wire [63:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [127:0] m_axi_wdata;
  output wire [15:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [VRB_BEAMS-1:0] in_beam_live;
  output wire [VRB_BEAMS*FW-1:0] in_beam_newest;
  output wire [VRB_BEAMS*FW-1:0] in_beam_start;
  output wire [VRB_BEAMS*RW-1:0] in_beam_restarts;
  output wire [VRB_BEAMS-1:0] wr_beam_landed_valid;
  output wire [VRB_BEAMS*FW-1:0] wr_beam_landed;
  output wire [1:0] in_cnt_framing;
  output wire in_cnt_room;
  output wire in_cnt_late;
  output wire in_cnt_gap;
  output wire in_cnt_idle;
  output wire wr_cnt_pkt;
  output wire wr_cnt_err;
  output wire in_busy;
  output wire wr_busy;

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
  wire wr_pkt_ready;
  wire [BW-1:0] in_pkt_beam;
  wire [CW-1:0] in_pkt_channel;
  wire [FW-1:0] in_pkt_frame;
  wire [RW-1:0] in_pkt_restarts;
  wire in_pkt_class;
  wire in_pkt_span;
  wire in_beat_valid;
  wire wr_beat_ready;
  wire [127:0] in_beat_data;
  wire in_beat_last;

  wire [VRB_BEAMS*FW-1:0] in_beam_closed;

  mfb_vrb_in u_in (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .AXI_ID_W(4)
  ) u_wr (
      .clk                 (clk),
      .rst_n               (rst_n),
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

endmodule
