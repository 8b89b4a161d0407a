// Place of the next beat within its dump, from the beats the stream has taken
localparam logic [1:0] PLACE_HEADER0 = 2'd0;
localparam logic [1:0] PLACE_HEADER1 = 2'd1;
localparam logic [1:0] PLACE_PACKET = 2'd2;
localparam logic [1:0] PLACE_DATA = 2'd3;

logic [1:0] place;
logic [VRB_BEAT_W-1:0] data_left;

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    place <= PLACE_HEADER0;
    data_left <= '0;
  end else if (beat_take) begin
    case (place)
      PLACE_HEADER0: place <= PLACE_HEADER1;
      PLACE_HEADER1: place <= PLACE_PACKET;
      PLACE_PACKET: begin
        if (m_axis_dump_tlast) begin
          place <= PLACE_HEADER0;
        end else if (beat_state == VRB_STATE_VALID) begin
          place <= PLACE_DATA;
          data_left <= VRB_BEAT_W'(VRB_DATA_BEATS);
        end
      end
      default: begin
        data_left <= data_left - 1'b1;
        if (data_left == 1) place <= PLACE_PACKET;
      end
    endcase
  end
end
