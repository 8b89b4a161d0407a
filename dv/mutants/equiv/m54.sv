// Tree initialization stage against one of its mutants, from a reset in the first cycle
//
// The history RAM, the plan queue and the output queue are replaced by the shells at the end of this
// file, and the job script ties each shell's outputs in both copies to one set of free inputs. The
// RAM and the plan table are not reset, so this covers any contents that the two copies share. It
// is sound because the proof also shows that both copies ask exactly the same of each shell at every
// clock, and the real units answer equal requests equally. Queue data is compared only with a row
// valid, as at the ports.
module mfb_fdmt_tree_init_miter (
    input wire clk,
    input wire rst_n,
    input wire regs_plan_we,
    input wire [3:0] regs_plan_table,
    input wire [15:0] regs_plan_entry,
    input wire [27:0] regs_plan_data,
    input wire in_ch_valid,
    input wire [7:0] in_ch_value,
    input wire in_ch_first,
    input wire in_ch_last,
    input wire in_spec_beam,
    input wire [63:0] in_spec_index,
    input wire in_spec_restart,
    input wire init_row_ready,
    input wire [23:0] free_history,
    input wire free_plan_valid,
    input wire free_plan_valid_next,
    input wire [2:0] free_plan_rows,
    input wire free_plan_first,
    input wire free_plan_last,
    input wire free_out_valid,
    input wire [84:0] free_out_rdata,
    input wire [2:0] free_out_count
);
  `define PORTS(p) \
    .clk(clk), .rst_n(rst_n), .regs_plan_we(regs_plan_we), .regs_plan_table(regs_plan_table), \
    .regs_plan_entry(regs_plan_entry), .regs_plan_data(regs_plan_data), .in_ch_valid(in_ch_valid), \
    .in_ch_ready(p``_ready), .in_ch_value(in_ch_value), .in_ch_first(in_ch_first), .in_ch_last(in_ch_last), \
    .in_spec_beam(in_spec_beam), .in_spec_index(in_spec_index), .in_spec_restart(in_spec_restart), \
    .init_row_valid(p``_valid), .init_row_ready(init_row_ready), .init_row_value(p``_value), \
    .init_row_first(p``_first), .init_row_last(p``_last), .init_row_odd(p``_odd), .init_spec_beam(p``_beam), \
    .init_spec_index(p``_index), .init_spec_restart(p``_restart), .init_idle_next(p``_idle)
  wire g_ready, m_ready, g_valid, m_valid, g_first, m_first, g_last, m_last, g_odd, m_odd;
  wire g_beam, m_beam, g_restart, m_restart, g_idle, m_idle;
  wire [15:0] g_value, m_value;
  wire [63:0] g_index, m_index;
  mfb_fdmt_tree_init gold (`PORTS(g));
  mfb_fdmt_tree_init_mutant gate (`PORTS(m));

  // Internal accesses of both copies, connected by the job script
  wire g_take, m_take;
  wire g_history_en, m_history_en, g_history_we, m_history_we;
  wire [6:0] g_history_addr, m_history_addr;
  wire [23:0] g_history_wdata, m_history_wdata;
  wire g_out_push, m_out_push, g_out_pop, m_out_pop;
  wire [84:0] g_out_wdata, m_out_wdata;

  // Reset in the first cycle
  reg first = 1'b1;
  reg seen_reset = 1'b0;
  always @(posedge clk) begin
    first <= 1'b0;
    if (!rst_n) seen_reset <= 1'b1;
  end
  always @* if (first) assume (!rst_n);

  // The input unit's channel rules: nothing offered in reset, and channels in order from a
  // spectrum's first channel, so the held descriptor is loaded before it is used
  reg started = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else if (in_ch_valid && in_ch_first && g_ready) started <= 1'b1;
  end
  always @* begin
    if (!rst_n) assume (!in_ch_valid);
    if (in_ch_valid && !in_ch_first) assume (started);
  end

  // Outputs must agree once reset has been seen, and row fields only with a row valid
  always @* begin
    if (seen_reset && rst_n) begin
      assert (g_ready == m_ready);
      assert (g_valid == m_valid);
      assert (g_idle == m_idle);
      if (g_valid) begin
        assert (g_value == m_value && g_first == m_first && g_last == m_last && g_odd == m_odd);
        assert (g_beam == m_beam && g_index == m_index && g_restart == m_restart);
      end
    end
  end

  // Memory and queue accesses must agree at every clock, in reset too
  always @* begin
    assert (g_take == m_take);
    assert (g_history_en == m_history_en);
    if (g_history_en) begin
      assert (g_history_we == m_history_we && g_history_addr == m_history_addr);
      if (g_history_we) assert (g_history_wdata == m_history_wdata);
    end
    assert (g_out_push == m_out_push && g_out_pop == m_out_pop);
    if (g_out_push) assert (g_out_wdata == m_out_wdata);
  end
endmodule

// Shells of the history RAM, the plan queue and the output queue
module mfb_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input wire clk,
    input wire ram_en,
    input wire ram_we,
    input wire [ADDR_W-1:0] ram_addr,
    input wire [WIDTH-1:0] ram_wdata,
    output wire [WIDTH-1:0] ram_rdata
);
  assign ram_rdata = $anyseq;
endmodule

module mfb_fdmt_tree_plan #(
    parameter WIDTH   = 28,
    parameter ENTRIES = 64,
    parameter ADDR_W  = 6
) (
    input wire clk,
    input wire rst_n,
    input wire plan_flush,
    input wire plan_we,
    input wire [ADDR_W-1:0] plan_waddr,
    input wire [WIDTH-1:0] plan_wdata,
    input wire plan_pop,
    output wire plan_valid,
    output wire plan_valid_next,
    output wire [WIDTH-1:0] plan_data,
    output wire plan_first,
    output wire plan_last
);
  assign plan_valid = $anyseq;
  assign plan_valid_next = $anyseq;
  assign plan_data  = $anyseq;
  assign plan_first = $anyseq;
  assign plan_last  = $anyseq;
endmodule

module mfb_fdmt_tree_fifo #(
    parameter WIDTH  = 16,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire fifo_push,
    input wire [WIDTH-1:0] fifo_wdata,
    input wire fifo_pop,
    output wire fifo_valid,
    output wire [WIDTH-1:0] fifo_rdata,
    output wire [ADDR_W:0] fifo_count
);
  assign fifo_valid = $anyseq;
  assign fifo_rdata = $anyseq;
  assign fifo_count = $anyseq;
endmodule
