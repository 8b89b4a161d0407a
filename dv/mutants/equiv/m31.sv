// Decimator against one of its mutants, from a reset in the first cycle
module mfb_dec_miter (
    input wire clk,
    input wire rst_n,
    input wire ingest_smp_valid,
    input wire [63:0] ingest_smp_data,
    input wire ingest_smp_pad,
    input wire ingest_smp_last,
    input wire ingest_smp_short,
    input wire ctx_ser_valid,
    input wire [127:0] ctx_ser_desc_wide,
    input wire ctx_ser_bank,
    input wire [6:0] clus_fifo_free,
    input wire time_slot_done
);
  `define PORTS(p) \
    .clk(clk), .rst_n(rst_n), .ingest_smp_valid(ingest_smp_valid), .ingest_smp_ready(p``_ready), \
    .ingest_smp_data(ingest_smp_data), .ingest_smp_pad(ingest_smp_pad), .ingest_smp_last(ingest_smp_last), \
    .ingest_smp_short(ingest_smp_short), .ctx_ser_valid(ctx_ser_valid), .ctx_ser_ready(p``_ser_ready), \
    .ctx_ser_desc(ctx_ser_desc_wide[0+:$bits(g_desc)]), .ctx_ser_bank(ctx_ser_bank), .clus_fifo_free(clus_fifo_free), \
    .time_slot_done(time_slot_done), .dec_slot_valid(p``_valid), .dec_slot_level(p``_level), .dec_slot_pos(p``_pos), \
    .dec_slot_first(p``_first), .dec_slot_last(p``_last), .dec_slot_bank(p``_bank), .dec_slot_desc(p``_desc), \
    .dec_slot_short(p``_short), .dec_slot_pad(p``_pad), .dec_slot_data(p``_data), .dec_idle(p``_idle)
  wire g_ready, m_ready, g_ser_ready, m_ser_ready, g_valid, m_valid, g_first, m_first, g_last, m_last;
  wire g_bank, m_bank, g_short, m_short, g_pad, m_pad, g_idle, m_idle;
  wire [7:0] g_level, m_level;
  wire [15:0] g_pos, m_pos;
  wire [127:0] g_desc, m_desc;
  wire [31:0] g_data, m_data;
  mfb_dec gold (`PORTS(g));
  mfb_dec_mutant gate (`PORTS(m));

  // Outputs must agree once reset has been seen, and slot fields only with a slot valid
  reg first = 1'b1;
  reg seen_reset = 1'b0;
  always @(posedge clk) begin
    first <= 1'b0;
    if (!rst_n) seen_reset <= 1'b1;
  end
  always @* if (first) assume (!rst_n);
  always @* begin
    if (seen_reset && rst_n) begin
      assert (g_ready == m_ready);
      assert (g_ser_ready == m_ser_ready);
      assert (g_valid == m_valid);
      assert (g_idle == m_idle);
      if (g_valid) begin
        assert (g_level == m_level && g_pos == m_pos && g_first == m_first && g_last == m_last);
        assert (g_bank == m_bank && g_desc == m_desc && g_short == m_short);
        assert (g_pad == m_pad && g_data == m_data);
      end
    end
  end
endmodule
