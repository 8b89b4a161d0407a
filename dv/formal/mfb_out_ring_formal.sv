// Ring fill of the ring writer against free lists, a free bus and a tail that software moves
module mfb_out_ring_formal #(
    parameter int SIZE_MAX = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [20:0] ring_size,
    input logic ring_reset,
    input logic [20:0] tail_step,
    input logic coin_lst_valid,
    input logic [255:0] coin_lst_rec,
    input logic coin_lst_first,
    input logic coin_lst_last,
    input logic [1:0] coin_mode,
    input logic coin_trg_valid,
    input logic [127:0] coin_trg_rec,
    input logic coin_trg_bank,
    input logic coin_trg_veto,
    input logic m_axi_ring_awready,
    input logic m_axi_ring_wready,
    input logic [1:0] m_axi_ring_bresp,
    input logic m_axi_ring_bvalid,
    input logic m_axis_trig_tready
);

  `include "mfb_defs.vh"

  localparam int INDEX_W = 20;

  logic coin_lst_ready;
  logic [20:0] ring_head;
  logic [20:0] ring_tail;
  logic out_idle;

  mfb_out dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_ring_base    (64'h0000_0000_8000_0000),
      .regs_ring_size    (ring_size),
      .regs_ring_tail    (ring_tail),
      .regs_ring_reset   (ring_reset),
      .regs_thr_bank0    ('0),
      .regs_thr_bank1    ('0),
      .regs_coin_mode    (coin_mode),
      .coin_lst_valid    (coin_lst_valid),
      .coin_lst_ready    (coin_lst_ready),
      .coin_lst_rec      (coin_lst_rec),
      .coin_lst_first    (coin_lst_first),
      .coin_lst_last     (coin_lst_last),
      .coin_trg_valid    (coin_trg_valid),
      .coin_trg_rec      (coin_trg_rec),
      .coin_trg_bank     (coin_trg_bank),
      .coin_trg_veto     (coin_trg_veto),
      .m_axi_ring_awid   (),
      .m_axi_ring_awaddr (),
      .m_axi_ring_awlen  (),
      .m_axi_ring_awsize (),
      .m_axi_ring_awburst(),
      .m_axi_ring_awvalid(),
      .m_axi_ring_awready(m_axi_ring_awready),
      .m_axi_ring_wdata  (),
      .m_axi_ring_wstrb  (),
      .m_axi_ring_wlast  (),
      .m_axi_ring_wvalid (),
      .m_axi_ring_wready (m_axi_ring_wready),
      .m_axi_ring_bid    ('0),
      .m_axi_ring_bresp  (m_axi_ring_bresp),
      .m_axi_ring_bvalid (m_axi_ring_bvalid),
      .m_axi_ring_bready (),
      .m_axis_trig_tdata (),
      .m_axis_trig_tvalid(),
      .m_axis_trig_tlast (),
      .m_axis_trig_tready(m_axis_trig_tready),
      .out_ring_head     (ring_head),
      .out_set_done      (),
      .out_set_bank      (),
      .out_irq_list      (),
      .out_cnt_list      (),
      .out_cnt_list_drop (),
      .out_cnt_cand_drop (),
      .out_cnt_trig      (),
      .out_cnt_trig_drop (),
      .out_cnt_trig_veto (),
      .out_cnt_axi_err   (),
      .out_idle          (out_idle)
  );

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    assume (rst_n == !init);
  end

  // A small ring whose size stays put, and ring resets only while idle as the registers allow
  always_comb begin
    assume (ring_size >= 21'd2 && ring_size <= 21'(SIZE_MAX));
    assume (!ring_reset || out_idle);
  end

  always_ff @(posedge clk) begin
    if (!init) assume (ring_size == $past(ring_size));
  end

  // Lists as the coincidence stage sends them: a header whose count gives the records that follow
  logic [7:0] records_left;
  wire accept = coin_lst_valid && coin_lst_ready;
  wire [7:0] header_count = coin_lst_rec[MFB_LH_COUNT_LSB+:8];

  always_comb begin
    assume (coin_lst_first == (records_left == 8'd0));
    assume (coin_lst_last == ((records_left == 8'd0) ? (header_count == 8'd0) : (records_left == 8'd1)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) records_left <= 8'd0;
    else if (accept) records_left <= coin_lst_first ? header_count : records_left - 8'd1;
  end

  // Fill from the head and tail indices, with a lap when the wrap bits differ
  function automatic logic [21:0] fill_of(input logic [20:0] head, input logic [20:0] tail,
                                          input logic [20:0] size);
    logic [21:0] lap;
    lap = (head[INDEX_W] != tail[INDEX_W]) ? {1'b0, size} : 22'd0;
    return lap + {2'b00, head[INDEX_W-1:0]} - {2'b00, tail[INDEX_W-1:0]};
  endfunction

  wire [21:0] fill = fill_of(ring_head, ring_tail, ring_size);

  // Software frees records at any pace, but never more than the fill, and resets the tail
  // with the ring
  wire [21:0] tail_sum = {2'b00, ring_tail[INDEX_W-1:0]} + {1'b0, tail_step};
  wire tail_wraps = tail_sum >= {1'b0, ring_size};
  wire [21:0] tail_index = tail_wraps ? tail_sum - {1'b0, ring_size} : tail_sum;

  always_comb begin
    assume ({1'b0, tail_step} <= fill);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_tail <= 21'd0;
    else if (ring_reset) ring_tail <= 21'd0;
    else ring_tail <= {ring_tail[INDEX_W] ^ tail_wraps, tail_index[INDEX_W-1:0]};
  end

  // The head never passes the tail by more than the ring size
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      assert (fill <= {1'b0, ring_size});
    end
  end

  // Invariants that make the proof inductive: the write cursor runs ahead of the head by no
  // more than the free space the list found, and the stored free space never overstates it
  wire [21:0] cursor_fill = fill_of(dut.cursor, ring_tail, ring_size);
  wire [21:0] free_now = {1'b0, ring_size} - fill;

  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      assert (ring_tail[INDEX_W-1:0] < ring_size[INDEX_W-1:0]);
      assert (ring_head[INDEX_W-1:0] < ring_size[INDEX_W-1:0]);
      assert (dut.cursor[INDEX_W-1:0] < ring_size[INDEX_W-1:0]);
      assert (cursor_fill <= {1'b0, ring_size});
      assert (fill <= cursor_fill);
      assert ((dut.list_active && dut.list_fits) || dut.cursor == ring_head);
      assert (!dut.list_active || !dut.list_fits ||
              cursor_fill + {14'd0, records_left} <= {1'b0, ring_size});
      assert (dut.list_active || records_left == 8'd0);
      assert (dut.list_taking == (records_left != 8'd0));
      assert (dut.list_active || dut.settle != 2'd0 || !dut.addr_ready || dut.free_q <= free_now);
    end
  end

endmodule
