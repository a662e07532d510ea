// Link-side AXI rules held by the isolation stage across DMA resets.
module mst_axi_iso_chk (
    input logic clk,
    input logic rst_bus,
    input logic rst,
    input logic [63:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast,
    input logic [63:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic s_axi_rvalid,
    input logic s_axi_bvalid,
    input logic s_axi_awready,
    input logic s_axi_arready,
    input logic quiet,
    input logic s_axi_wready,
    input logic [15:0] m_axi_wstrb,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic m_axi_rready,
    input logic m_axi_rlast
);

  // VALID HELD UNTIL READY
  aw_hold :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus))
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen));
  ar_hold :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus))
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr) && $stable(m_axi_arlen));
  w_hold :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus))
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wlast));

  // NOTHING REACHES A DMA IN RESET OR BEFORE THE OLD WORK IS DONE
  no_response_in_reset :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) (rst || !quiet) |-> !s_axi_rvalid && !s_axi_bvalid);
  no_request_in_reset :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) (rst || !quiet) |-> !s_axi_awready && !s_axi_arready);

  // LINK RESET IN MID-TRAFFIC
  closed_in_bus_reset :
  assert property (@(posedge clk) rst_bus |->
    !s_axi_awready && !s_axi_arready && !s_axi_wready && !s_axi_bvalid && !s_axi_rvalid);
  clean_after_bus_reset :
  assert property (@(posedge clk) rst_bus |=> quiet && !m_axi_awvalid && !m_axi_arvalid);

  // OLD WORK ENDS
  drains :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus || rst)) !quiet |-> ##[1:4096] quiet);

  // W BURSTS AGAINST LINK AWS
  // An AW is counted when first shown, because a W beat may pass before its AW is accepted.
  logic       aw_seen;
  logic [1:0] w_queue_count;
  logic [7:0] w_queue_len[0:1];
  logic [8:0] w_beat;
  logic [3:0] b_aw_count;
  logic [3:0] b_w_count;
  logic [1:0] r_open_count;

  wire aw_issue = m_axi_awvalid && !aw_seen;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire w_fire_last = w_fire && m_axi_wlast;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire r_fire_last = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire [7:0] w_head_len = (w_queue_count != 2'd0) ? w_queue_len[0] : m_axi_awlen;

  always_ff @(posedge clk) begin
    if (rst_bus) begin
      aw_seen       <= 1'b0;
      w_queue_count <= 2'd0;
      w_beat        <= 9'd0;
      b_aw_count    <= 4'd0;
      b_w_count     <= 4'd0;
      r_open_count  <= 2'd0;
    end else begin
      aw_seen <= m_axi_awvalid && !m_axi_awready;
      if (w_fire_last) begin
        w_beat <= 9'd0;
        w_queue_len[0] <= w_queue_len[1];
        if (aw_issue) begin
          if (w_queue_count == 2'd1) w_queue_len[0] <= m_axi_awlen;
          else w_queue_len[1] <= m_axi_awlen;
        end else begin
          w_queue_count <= w_queue_count - 2'd1;
        end
      end else begin
        if (w_fire) w_beat <= w_beat + 9'd1;
        if (aw_issue) begin
          w_queue_len[w_queue_count[0]] <= m_axi_awlen;
          w_queue_count <= w_queue_count + 2'd1;
        end
      end
      b_aw_count   <= b_aw_count + (m_axi_awvalid && m_axi_awready) - b_fire;
      b_w_count    <= b_w_count + w_fire_last - b_fire;
      r_open_count <= r_open_count + (m_axi_arvalid && m_axi_arready) - r_fire_last;
    end
  end

  w_after_aw :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) m_axi_wvalid |-> w_queue_count != 2'd0 || aw_issue);
  w_burst_length :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus))
    m_axi_wvalid |-> m_axi_wlast == (w_beat == {1'b0, w_head_len}));
  one_write_burst :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) w_queue_count <= 2'd1);

  // FILLER BEATS AND THE END OF OLD WORK
  filler_no_strobe :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) !quiet && m_axi_wvalid |-> m_axi_wstrb == '0);
  quiet_link_clean :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) !quiet ##1 quiet |->
    !m_axi_awvalid && w_queue_count == 2'd0 && w_beat == 9'd0 && b_aw_count == 4'd0 &&
    b_w_count == 4'd0 && r_open_count == 2'd0);
  no_write_data_in_reset :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) (rst || !quiet) |-> !s_axi_wready);

endmodule

bind mst_axi_iso mst_axi_iso_chk u_chk (.*);

// Link AWs against the addresses handed over by the DMA.
module mst_axi_iso_aw_chk (
    input logic clk,
    input logic rst_bus,
    input logic [63:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic [63:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready
);

  logic        shown;  // the link AW of this cycle was already counted
  logic [ 1:0] owed;  // DMA AWs taken and not yet shown on the link
  logic [71:0] owed_aw;

  wire take = s_axi_awvalid && s_axi_awready;
  wire show = m_axi_awvalid && !shown;

  always_ff @(posedge clk) begin
    if (rst_bus) begin
      shown <= 1'b0;
      owed  <= 2'd0;
    end else begin
      shown <= m_axi_awvalid && !m_axi_awready;
      owed  <= owed + take - show;
      if (take) owed_aw <= {s_axi_awaddr, s_axi_awlen};
    end
  end

  // A link AW must come from a DMA handshake that has already completed, or the DMA may
  // still offer the same address and have it sent twice.
  aw_handed_over :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus))
    show |-> owed != 2'd0 && {m_axi_awaddr, m_axi_awlen} == owed_aw);
  aw_one_owed :
  assert property (@(posedge clk) disable iff ($sampled(rst_bus)) owed <= 2'd1);

endmodule

bind mst_axi_iso mst_axi_iso_aw_chk u_aw_chk (.*);
