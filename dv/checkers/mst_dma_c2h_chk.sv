// Open write bursts, page limits and producer indices of the card-to-host writer.
module mst_dma_c2h_chk (
    input logic clk,
    input logic rst,
    input logic rst_bus,
    input logic [63:0] rx_base,
    input logic [4:0] rx_size_log2,
    input logic [15:0] rx_prod,
    input logic [63:0] evt_base,
    input logic [4:0] evt_size_log2,
    input logic [15:0] evt_prod,
    input logic s_rx_valid,
    input logic s_rx_ready,
    input logic s_rx_last,
    input logic [10:0] s_rx_len,
    input logic rx_release,
    input logic s_evt_valid,
    input logic s_evt_ready,
    input logic [63:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);

  localparam int OPEN_MAX = 8;
  localparam int SLOTS = 16;  // room to see an overflow rather than wrap over it

  wire reset = rst || rst_bus;

  typedef enum logic [1:0] {
    PAYLOAD,
    HEADER,
    RECORDS
  } kind_t;

  // BURST CLASS FROM ITS ADDRESS
  // The testbenches place the two rings apart, so the address alone tells the kind.
  function automatic kind_t kind_of(input logic [63:0] address);
    logic [63:0] rx_offset = address - rx_base;
    logic [63:0] evt_offset = address - evt_base;
    if (evt_offset < (64'd32 << evt_size_log2)) return RECORDS;
    if (rx_offset < (64'd2048 << rx_size_log2) && rx_offset[10:0] == 11'd0) return HEADER;
    return PAYLOAD;
  endfunction

  // OPEN BURSTS, OLDEST FIRST
  logic  [63:0] open_addr   [SLOTS];
  logic  [ 7:0] open_len    [SLOTS];
  kind_t        open_kind   [SLOTS];
  logic  [ 4:0] open_count;
  logic  [ 3:0] open_head;
  logic  [15:0] records_answered;
  logic  [15:0] headers_answered;
  logic         aw_shown;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire [3:0] open_tail = open_head + open_count[3:0];
  kind_t head_kind;
  assign head_kind = open_kind[open_head];

  always_ff @(posedge clk) begin
    if (reset) begin
      open_count       <= '0;
      open_head        <= '0;
      records_answered <= '0;
      headers_answered <= '0;
      aw_shown         <= 1'b0;
    end else begin
      aw_shown <= m_axi_awvalid && !m_axi_awready;
      if (aw_fire) begin
        open_addr[open_tail] <= m_axi_awaddr;
        open_len[open_tail]  <= m_axi_awlen;
        open_kind[open_tail] <= kind_of(m_axi_awaddr);
      end
      open_count <= open_count + 5'(aw_fire) - 5'(b_fire);
      if (b_fire) begin
        open_head <= open_head + 4'd1;
        if (head_kind == RECORDS) records_answered <= records_answered + 16'((open_len[open_head] + 1) / 2);
        if (head_kind == HEADER) headers_answered <= headers_answered + 16'd1;
      end
    end
  end

  // A header may leave only when no payload burst of its own entry is still open.
  function automatic bit payload_open_in(input logic [63:0] entry);
    for (int i = 0; i < SLOTS; i++) begin
      if (5'(i) < open_count && open_kind[4'(open_head + 4'(i))] == PAYLOAD &&
          open_addr[4'(open_head + 4'(i))][63:11] == entry[63:11])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // OPEN BURSTS
  at_most_eight_open :
  assert property (@(posedge clk) disable iff ($sampled(reset)) open_count <= OPEN_MAX);
  no_address_at_eight :
  assert property (@(posedge clk) disable iff ($sampled(reset)) open_count == OPEN_MAX && !b_fire |-> !aw_fire);
  response_after_burst :
  assert property (@(posedge clk) disable iff ($sampled(reset)) b_fire |-> open_count != 0);

  // PAGES
  no_page_crossing :
  assert property (@(posedge clk) disable iff ($sampled(reset))
    m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + 13'(({5'd0, m_axi_awlen} + 13'd1) << 4) <= 13'd4096);
  burst_size :
  assert property (@(posedge clk) disable iff ($sampled(reset)) m_axi_awvalid |-> m_axi_awlen <= 8'd15);

  // PRODUCER INDICES
  // The difference wraps to a large value as soon as an index passes the answered count.
  event_index_covers_answered :
  assert property (@(posedge clk) disable iff ($sampled(reset)) 16'(records_answered - evt_prod) <= 16'd64);
  receive_index_covers_answered :
  assert property (@(posedge clk) disable iff ($sampled(reset)) 16'(headers_answered - rx_prod) <= 16'd8);
  header_after_payload :
  assert property (@(posedge clk) disable iff ($sampled(reset))
    m_axi_awvalid && !aw_shown && kind_of(m_axi_awaddr) == HEADER |-> !payload_open_in(m_axi_awaddr));
  indices_catch_up :
  assert property (@(posedge clk) disable iff ($sampled(reset))
    open_count == 0 |-> records_answered == evt_prod && headers_answered == rx_prod);

  // RX FIFO RELEASE
  // The RX FIFO gives an entry back on the edge on which RX_PROD covers it, and never in reset.
  release_on_header_answer :
  assert property (@(posedge clk) disable iff ($sampled(reset)) rx_release == (b_fire && head_kind == HEADER));
  release_with_index :
  assert property (@(posedge clk) disable iff ($sampled(reset)) rx_release |=> rx_prod == $past(rx_prod) + 16'd1);
  no_release_in_reset :
  assert property (@(posedge clk) reset |-> !rx_release);

  // SOURCES
  record_there :
  assert property (@(posedge clk) disable iff ($sampled(reset)) s_evt_ready |-> s_evt_valid);
  entry_fits :
  assert property (@(posedge clk) disable iff ($sampled(reset)) s_rx_valid |-> s_rx_len != 11'd0 && s_rx_len <= 11'd2032);

  // RECEIVED BEATS
  // Framed by the length that comes with the first beat of each entry. Either reset restarts
  // the RX FIFO's output at the first beat of an entry.
  logic [6:0] rx_taken_count;
  logic [6:0] rx_entry_beats;
  wire rx_taken = s_rx_valid && s_rx_ready;
  wire [6:0] rx_len_beats = 7'((s_rx_len + 11'd15) >> 4);
  wire [6:0] rx_beats_now = (rx_taken_count == 7'd0) ? rx_len_beats : rx_entry_beats;
  wire rx_final_beat = rx_taken_count + 7'd1 == rx_beats_now;

  always_ff @(posedge clk) begin
    if (reset) begin
      rx_taken_count <= '0;
      rx_entry_beats <= '0;
    end else if (rx_taken) begin
      rx_taken_count <= rx_final_beat ? 7'd0 : rx_taken_count + 7'd1;
      if (rx_taken_count == 7'd0) rx_entry_beats <= rx_len_beats;
    end
  end

  last_on_final_beat :
  assert property (@(posedge clk) disable iff ($sampled(reset)) rx_taken |-> s_rx_last == rx_final_beat);
  no_beat_in_reset :
  assert property (@(posedge clk) reset |-> !s_rx_ready);

  // COVER
  eight_open :
  cover property (@(posedge clk) disable iff ($sampled(reset)) open_count == OPEN_MAX);
  full_record_burst :
  cover property (@(posedge clk) disable iff ($sampled(reset)) aw_fire && kind_of(m_axi_awaddr) == RECORDS &&
    m_axi_awlen == 8'd15);

endmodule

bind mst_dma_c2h mst_dma_c2h_chk u_chk (.*);
