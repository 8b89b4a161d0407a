// Cover points of the test plan that no unit checker holds
module mfb_plan_cover (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    m_axi_ctx_arvalid,
    m_axi_ctx_arready,
    m_axi_ctx_rdata,
    m_axi_ctx_rvalid,
    m_axi_ctx_rready,
    m_axi_ctx_rlast,
    m_axi_ring_awvalid,
    m_axi_ring_awready,
    m_axi_ring_bvalid,
    m_axi_ring_bready,
    m_axis_trig_tvalid,
    m_axis_trig_tready,
    regs_idle,
    regs_swap_pending,
    regs_bank_next,
    time_verdict_valid,
    time_verdict,
    topk_lst_valid,
    topk_lst_ready,
    topk_lst_rec,
    topk_lst_first,
    topk_lst_last,
    out_cnt_list_drop,
    out_cnt_trig_drop,
    ingest_cnt_missing,
    ingest_cnt_order
);

  `include "mfb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [MFB_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [1:0] s_axil_rresp;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic m_axi_ctx_arvalid;
  input logic m_axi_ctx_arready;
  input logic [MFB_AXI_DATA_W-1:0] m_axi_ctx_rdata;
  input logic m_axi_ctx_rvalid;
  input logic m_axi_ctx_rready;
  input logic m_axi_ctx_rlast;
  input logic m_axi_ring_awvalid;
  input logic m_axi_ring_awready;
  input logic m_axi_ring_bvalid;
  input logic m_axi_ring_bready;
  input logic m_axis_trig_tvalid;
  input logic m_axis_trig_tready;
  input logic regs_idle;
  input logic regs_swap_pending;
  input logic regs_bank_next;
  input logic time_verdict_valid;
  input logic [1:0] time_verdict;
  input logic topk_lst_valid;
  input logic topk_lst_ready;
  input logic [MFB_REC_W-1:0] topk_lst_rec;
  input logic topk_lst_first;
  input logic topk_lst_last;
  input logic out_cnt_list_drop;
  input logic out_cnt_trig_drop;
  input logic [10:0] ingest_cnt_missing;
  input logic ingest_cnt_order;

  default clocking cb @(posedge clk);
  endclocking

  // Register address classes
  typedef enum logic [3:0] {
    ADDR_UNMAPPED,
    ADDR_READ_ONLY,
    ADDR_NEEDS_IDLE,
    ADDR_THRESHOLD,
    ADDR_WINDOW,
    ADDR_WINDOW_BEYOND,
    ADDR_TAIL,
    ADDR_FREE
  } addr_class_t;

  function automatic addr_class_t class_of(input logic [MFB_AXIL_ADDR_W-1:0] address);
    logic [11:0] word;
    word = {address[11:2], 2'b00};
    if (word <= 12'h00C || word == 12'h014 || word == 12'h034 || (word >= 12'h100 && word <= 12'h14C))
      return ADDR_READ_ONLY;
    if (word >= 12'h018 && word <= 12'h030) return ADDR_NEEDS_IDLE;
    if (word == 12'h038) return ADDR_TAIL;
    if (word == 12'h010 || word == 12'h03C || word == 12'h040) return ADDR_FREE;
    if ((word >= 12'h080 && word <= 12'h094) || (word >= 12'h0A0 && word <= 12'h0B4)) return ADDR_THRESHOLD;
    if (word >= 12'h400 && word < 12'h800)
      return word[9:2] < MFB_TEMPLATES ? ADDR_WINDOW : ADDR_WINDOW_BEYOND;
    if (word >= 12'h800)
      return word[10:7] < MFB_TEMPLATES && word[6:2] < MFB_TAPS ? ADDR_WINDOW : ADDR_WINDOW_BEYOND;
    return ADDR_UNMAPPED;
  endfunction

  // Address and state of the write in flight, taken when its address and data are both in. The
  // two channels are accepted independently, so the data can come first.
  addr_class_t write_class;
  logic [MFB_AXIL_ADDR_W-1:0] write_addr;
  logic write_idle;
  logic write_swap_pending;
  logic write_active_bank;
  logic aw_taken;
  logic w_taken;

  wire aw_accept = s_axil_awvalid && s_axil_awready;
  wire w_accept = s_axil_wvalid && s_axil_wready;
  wire pair_in = (aw_accept || aw_taken) && (w_accept || w_taken);
  wire [MFB_AXIL_ADDR_W-1:0] pair_addr = aw_accept ? s_axil_awaddr : write_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken <= 1'b0;
      w_taken  <= 1'b0;
    end else if (pair_in) begin
      aw_taken <= 1'b0;
      w_taken  <= 1'b0;
    end else begin
      if (aw_accept) aw_taken <= 1'b1;
      if (w_accept) w_taken <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_accept) write_addr <= s_axil_awaddr;
    if (pair_in) begin
      write_class <= class_of(pair_addr);
      write_idle <= regs_idle;
      write_swap_pending <= regs_swap_pending;
      write_active_bank <= pair_addr[5] == regs_bank_next;
    end
  end

  wire refused = s_axil_bvalid && s_axil_bready && s_axil_bresp == MFB_AXI_RESP_SLVERR;

  // One refused write for each rule of the register map
  c_slverr_unmapped : cover property (disable iff (!rst_n) refused && write_class == ADDR_UNMAPPED);
  c_slverr_read_only : cover property (disable iff (!rst_n) refused && write_class == ADDR_READ_ONLY);
  c_slverr_not_idle :
  cover property (disable iff (!rst_n) refused && write_class == ADDR_NEEDS_IDLE && !write_idle);
  c_slverr_value :
  cover property (disable iff (!rst_n) refused && write_class == ADDR_NEEDS_IDLE && write_idle);
  c_slverr_swap_pending :
  cover property (disable iff (!rst_n)
      refused && (write_class == ADDR_THRESHOLD || write_class == ADDR_WINDOW) && write_swap_pending);
  c_slverr_active_bank :
  cover property (disable iff (!rst_n)
      refused && write_class == ADDR_THRESHOLD && write_active_bank && !write_idle && !write_swap_pending);
  c_slverr_window_beyond :
  cover property (disable iff (!rst_n) refused && write_class == ADDR_WINDOW_BEYOND);
  c_slverr_tail : cover property (disable iff (!rst_n) refused && write_class == ADDR_TAIL);
  c_slverr_read :
  cover property (disable iff (!rst_n)
      s_axil_rvalid && s_axil_rready && s_axil_rresp == MFB_AXI_RESP_SLVERR);

  // Bursts outstanding on the context read and ring write ports. They clear at the first clock
  // edge in reset rather than at once, so the cover still sees them at that edge.
  logic ctx_read_open;
  logic ring_write_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_read_open <= 1'b0;
      ring_write_open <= 1'b0;
    end else begin
      if (m_axi_ctx_arvalid && m_axi_ctx_arready) ctx_read_open <= 1'b1;
      else if (m_axi_ctx_rvalid && m_axi_ctx_rready && m_axi_ctx_rlast) ctx_read_open <= 1'b0;
      if (m_axi_ring_awvalid && m_axi_ring_awready) ring_write_open <= 1'b1;
      else if (m_axi_ring_bvalid && m_axi_ring_bready) ring_write_open <= 1'b0;
    end
  end

  c_reset_with_bursts_open : cover property (!rst_n && ctx_read_open && ring_write_open);
  c_reset_with_read_open : cover property (!rst_n && ctx_read_open);
  c_reset_with_write_open : cover property (!rst_n && ring_write_open);

  // Pending-peak bit of each level's look-back in a context record being read. The records'
  // verdicts come back in the order of the reads, so two are queued.
  localparam int PENDING_BIT = 2 * MFB_Y_W + 1;
  localparam int PENDING_BEAT = PENDING_BIT / MFB_CTX_DATA_W;

  logic [MFB_CTX_BEAT_W-1:0] read_beat;
  logic read_pending;
  logic [1:0] queue_pending;
  logic [1:0] queue_count;
  wire read_take = m_axi_ctx_rvalid && m_axi_ctx_rready;
  logic beat_pending;

  always_comb begin
    beat_pending = 1'b0;
    for (int level = 0; level < MFB_LEVELS; level++) begin
      if (read_beat == MFB_CTX_PEAK_BEAT + level * MFB_CTX_PEAK_LEVEL_BEATS + PENDING_BEAT)
        beat_pending = m_axi_ctx_rdata[PENDING_BIT%MFB_CTX_DATA_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat <= '0;
      read_pending <= 1'b0;
      queue_pending <= '0;
      queue_count <= '0;
    end else begin
      if (read_take) begin
        read_beat <= m_axi_ctx_rlast ? '0 : read_beat + 1'b1;
        read_pending <= m_axi_ctx_rlast ? 1'b0 : read_pending | beat_pending;
      end
      case ({
        read_take && m_axi_ctx_rlast, time_verdict_valid && queue_count != 0
      })
        2'b10: begin
          if (queue_count != 2) begin
            queue_pending[queue_count[0]] <= read_pending | beat_pending;
            queue_count <= queue_count + 1'b1;
          end
        end
        2'b01: begin
          queue_pending <= {1'b0, queue_pending[1]};
          queue_count <= queue_count - 1'b1;
        end
        2'b11: begin
          queue_pending <= queue_count == 2 ? {read_pending | beat_pending, queue_pending[1]} :
              {1'b0, read_pending | beat_pending};
        end
        default: ;
      endcase
    end
  end

  c_gap_with_pending_peak :
  cover property (disable iff (!rst_n)
      time_verdict_valid && queue_count != 0 && time_verdict == MFB_VERDICT_GAP && queue_pending[0]);

  // Lists and triggers
  wire list_take = topk_lst_valid && topk_lst_ready;

  c_list_empty : cover property (disable iff (!rst_n) list_take && topk_lst_first && topk_lst_last);
  c_list_carried_entry :
  cover property (disable iff (!rst_n) list_take && !topk_lst_first && topk_lst_rec[MFB_CR_CARRIED_BIT]);
  c_list_flush :
  cover property (disable iff (!rst_n) list_take && topk_lst_first && topk_lst_rec[MFB_LH_FLUSH_BIT]);
  c_list_old_bank_in_swap :
  cover property (disable iff (!rst_n)
      list_take && topk_lst_first && regs_swap_pending && topk_lst_rec[MFB_LH_CBANK_BIT] != regs_bank_next);
  c_trigger_held : cover property (disable iff (!rst_n) m_axis_trig_tvalid && !m_axis_trig_tready);
  c_list_dropped : cover property (disable iff (!rst_n) out_cnt_list_drop);
  c_trigger_dropped : cover property (disable iff (!rst_n) out_cnt_trig_drop);

  // Missing trials inside a block set, without an order error
  c_trial_jump : cover property (disable iff (!rst_n) ingest_cnt_missing != 0 && !ingest_cnt_order);

endmodule
