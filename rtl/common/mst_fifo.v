// Synchronous first-word fall-through FIFO, flops or a RAM with a prefetch buffer.
module mst_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 16
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count,
    output wire [$clog2(DEPTH+1)-1:0] free
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];
  localparam [PTR_W-1:0] LAST_PTR = LAST_INDEX[PTR_W-1:0];
  localparam integer BUF_DEPTH = 3;

  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg  [COUNT_W-1:0] free_reg;
  reg                full_reg;
  reg  [  PTR_W-1:0] wr_ptr_reg;
  wire               push = s_valid && s_ready;
  wire               pop = m_valid && m_ready;

  // Ready is gated by rst itself so that no transfer is taken in reset and the
  // first cycle after reset can already accept one.
  assign s_ready = !full_reg && !rst;
  assign count   = count_reg;
  assign free    = free_reg;

  // OCCUPANCY
  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg  <= {COUNT_W{1'b0}};
      free_reg   <= FULL_COUNT;
      full_reg   <= 1'b0;
      wr_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      count_reg <= count_next;
      free_reg  <= FULL_COUNT - count_next;
      full_reg  <= (count_next == FULL_COUNT);
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
    end
  end

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops

      reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg [PTR_W-1:0] rd_ptr_reg;
      reg             m_valid_reg;

      always @(posedge clk) begin
        if (push) begin
          mem_reg[wr_ptr_reg] <= s_data;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          rd_ptr_reg  <= {PTR_W{1'b0}};
          m_valid_reg <= 1'b0;
        end else begin
          m_valid_reg <= (count_next != {COUNT_W{1'b0}});
          if (pop) begin
            rd_ptr_reg <= (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
          end
        end
      end

      assign m_valid = m_valid_reg;
      assign m_data  = mem_reg[rd_ptr_reg];

    end else begin : g_ram

      // The RAM read is issued from registered state only and lands in a
      // three-entry buffer, so m_ready has no path to the RAM address.
      reg [COUNT_W-1:0] ram_count_reg;
      reg [PTR_W-1:0] rd_ptr_reg;
      reg inflight_reg;
      reg [WIDTH-1:0] buf_reg[0:BUF_DEPTH-1];
      reg [1:0] buf_head_reg;
      reg [1:0] buf_tail_reg;
      reg [1:0] buf_count_reg;
      reg [1:0] buf_count_next;
      reg m_valid_reg;
      wire [WIDTH-1:0] ram_rd_data;
      wire [2:0] buf_pending = {1'b0, buf_count_reg} + {2'b00, inflight_reg};
      wire rd_issue = (ram_count_reg != {COUNT_W{1'b0}}) && (buf_pending < 3'd3);

      mst_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (push),
          .wr_addr(wr_ptr_reg),
          .wr_data(s_data),
          .rd_en  (rd_issue),
          .rd_addr(rd_ptr_reg),
          .rd_data(ram_rd_data)
      );

      // RAM SIDE
      always @(posedge clk) begin
        if (rst) begin
          ram_count_reg <= {COUNT_W{1'b0}};
          rd_ptr_reg    <= {PTR_W{1'b0}};
          inflight_reg  <= 1'b0;
        end else begin
          inflight_reg <= rd_issue;
          if (push && !rd_issue) begin
            ram_count_reg <= ram_count_reg + 1'b1;
          end else if (rd_issue && !push) begin
            ram_count_reg <= ram_count_reg - 1'b1;
          end
          if (rd_issue) begin
            rd_ptr_reg <= (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
          end
        end
      end

      // PREFETCH BUFFER
      always @(*) begin
        buf_count_next = buf_count_reg;
        if (inflight_reg && !pop) begin
          buf_count_next = buf_count_reg + 1'b1;
        end else if (pop && !inflight_reg) begin
          buf_count_next = buf_count_reg - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (inflight_reg) begin
          buf_reg[buf_tail_reg] <= ram_rd_data;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          buf_head_reg  <= 2'd0;
          buf_tail_reg  <= 2'd0;
          buf_count_reg <= 2'd0;
          m_valid_reg   <= 1'b0;
        end else begin
          buf_count_reg <= buf_count_next;
          m_valid_reg   <= (buf_count_next != 2'd0);
          if (inflight_reg) begin
            buf_tail_reg <= (buf_tail_reg == 2'd2) ? 2'd0 : buf_tail_reg + 2'd1;
          end
          if (pop) begin
            buf_head_reg <= (buf_head_reg == 2'd2) ? 2'd0 : buf_head_reg + 2'd1;
          end
        end
      end

      assign m_valid = m_valid_reg;
      assign m_data  = buf_reg[buf_head_reg];

    end
  endgenerate

endmodule
