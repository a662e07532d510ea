// Formal harness of mst_fifo with one tracked entry and free data.
module mst_fifo_formal #(
    parameter integer WIDTH = 2,
    parameter integer DEPTH = 4,
    parameter integer KEEP_W = WIDTH,   // data bits compared, the rest held at zero
    parameter integer FILL_LIMIT = 1    // cycles an entry may wait before m_valid
) (
    input wire             clk,
    input wire             rst,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready,
    input wire             track_pick
);

  localparam integer COUNT_W = $clog2(DEPTH + 1);

  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [COUNT_W-1:0] count;
  wire [COUNT_W-1:0] free;

  mst_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count),
      .free   (free)
  );

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // ENVIRONMENT
  reg past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  always @(*) begin
    if (!past_valid) assume (rst);
  end

  generate
    if (KEEP_W < WIDTH) begin : g_zero_high
      always @(*) assume (s_data[WIDTH-1:KEEP_W] == 0);
    end
  endgenerate

  // TRACKED ENTRY
  reg               track_valid = 1'b0;
  reg [COUNT_W-1:0] track_ahead;
  reg [ KEEP_W-1:0] track_data;

  always @(posedge clk) begin
    if (rst) begin
      track_valid <= 1'b0;
    end else if (!track_valid) begin
      if (push && track_pick) begin
        track_valid <= 1'b1;
        track_data  <= s_data[KEEP_W-1:0];
        track_ahead <= count - pop;
      end
    end else if (pop) begin
      if (track_ahead == 0) track_valid <= 1'b0;
      else track_ahead <= track_ahead - 1'b1;
    end
  end

  // WAIT FOR OUTPUT
  reg [3:0] wait_count = 4'd0;
  always @(posedge clk) begin
    if (rst || m_valid || count == 0) wait_count <= 4'd0;
    else if (wait_count != 4'hf) wait_count <= wait_count + 1'b1;
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid && !rst) begin
      // order, loss and duplication
      if (track_valid && pop && track_ahead == 0) assert (m_data[KEEP_W-1:0] == track_data);
      if (track_valid) assert (track_ahead < count);

      // occupancy
      assert (count <= DEPTH);
      assert (count + free == DEPTH);
      if (!$past(rst))
        assert (count == $past(count) + $past(push) - $past(pop));

      // handshakes
      assert (s_ready == (count != DEPTH));
      if (m_valid) assert (count != 0);
      if (!$past(rst) && $past(m_valid && !m_ready)) begin
        assert (m_valid);
        assert (m_data[KEEP_W-1:0] == $past(m_data[KEEP_W-1:0]));
      end

      // progress
      assert (wait_count < FILL_LIMIT);
    end
    if (rst) assert (!s_ready);
    if (past_valid && $past(rst)) assert (!m_valid && count == 0);
  end

  // COVER
  always @(posedge clk) begin
    if (past_valid && !rst) begin
      cover (count == DEPTH && pop);
      cover (count == DEPTH - 1 && pop && push);
      cover (track_valid && pop && track_ahead == DEPTH - 1);
    end
  end

endmodule
