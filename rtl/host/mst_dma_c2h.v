// Card-to-host writer of received payload entries and event records.
module mst_dma_c2h (
    input wire clk,
    input wire rst,

    // RECEIVE RING
    input  wire        rx_enable,
    input  wire [63:0] rx_base,
    input  wire [ 4:0] rx_size_log2,
    input  wire [15:0] rx_cons,
    output wire [15:0] rx_prod,

    // EVENT RING
    input  wire        evt_enable,
    input  wire [63:0] evt_base,
    input  wire [ 4:0] evt_size_log2,
    input  wire [15:0] evt_cons,
    output wire [15:0] evt_prod,
    output wire        evt_drop_stb,

    // RECEIVED PAYLOAD
    input  wire         s_rx_valid,
    output wire         s_rx_ready,
    input  wire [127:0] s_rx_data,
    input  wire [ 15:0] s_rx_keep,
    // The entry length comes from the segment header, so the last flag is checked only
    // by the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         s_rx_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  5:0] s_rx_session,
    input  wire [ 10:0] s_rx_len,
    input  wire [ 31:0] s_rx_seq,

    // EVENT RECORDS
    input  wire         s_evt_valid,
    output wire         s_evt_ready,
    input  wire [255:0] s_evt_data,

    // AXI WRITE CHANNELS
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready
);

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_RX_ADDR = 4'd1;
  localparam [3:0] S_RX_DATA = 4'd2;
  localparam [3:0] S_RX_RESP = 4'd3;
  localparam [3:0] S_HDR_ADDR = 4'd4;
  localparam [3:0] S_HDR_DATA = 4'd5;
  localparam [3:0] S_HDR_RESP = 4'd6;
  localparam [3:0] S_EVT_ADDR = 4'd7;
  localparam [3:0] S_EVT_DATA = 4'd8;
  localparam [3:0] S_EVT_RESP = 4'd9;

  localparam integer RX_ENTRY_LOG2 = 11;  // 2 KiB per received segment
  localparam integer EVT_ENTRY_LOG2 = 5;  // 32 bytes per event record
  localparam [63:0] RX_PAYLOAD_OFFSET = 64'd16;

  reg [3:0] state_reg;
  reg [15:0] rx_prod_reg;
  reg [15:0] evt_prod_reg;
  reg [63:0] addr_reg;
  reg [6:0] beats_left_reg;
  reg [4:0] burst_left_reg;
  reg [5:0] session_reg;
  reg [10:0] len_reg;
  reg [31:0] seq_reg;
  reg [255:0] evt_reg;
  reg evt_half_reg;
  reg rx_turn_reg;  // receive entries and events take turns

  wire [15:0] rx_mask = (16'd1 << rx_size_log2) - 16'd1;
  wire [15:0] evt_mask = (16'd1 << evt_size_log2) - 16'd1;
  wire [15:0] rx_used = rx_prod_reg - rx_cons;
  wire [15:0] evt_used = evt_prod_reg - evt_cons;
  wire rx_full = rx_used[15:0] > rx_mask;
  wire evt_full = evt_used[15:0] > evt_mask;

  wire [63:0] rx_entry = rx_base + {37'd0, rx_prod_reg & rx_mask, {RX_ENTRY_LOG2{1'b0}}};
  wire [63:0] evt_entry = evt_base + {43'd0, evt_prod_reg & evt_mask, {EVT_ENTRY_LOG2{1'b0}}};
  wire [6:0] rx_beats = s_rx_len[10:4] + {6'd0, s_rx_len[3:0] != 4'd0};

  wire rx_go = s_rx_valid & rx_enable & ~rx_full;
  wire evt_go = s_evt_valid;
  wire pick_rx = rx_go & (rx_turn_reg | ~evt_go);
  wire pick_evt = evt_go & ~pick_rx;
  wire evt_drop = evt_full | ~evt_enable;

  wire [4:0] burst_beats = (beats_left_reg >= 7'd16) ? 5'd16 : beats_left_reg[4:0];

  wire aw_fire = m_axi_awvalid & m_axi_awready;
  wire w_fire = m_axi_wvalid & m_axi_wready;

  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= S_IDLE;
      rx_prod_reg    <= 16'd0;
      evt_prod_reg   <= 16'd0;
      addr_reg       <= 64'd0;
      beats_left_reg <= 7'd0;
      burst_left_reg <= 5'd0;
      session_reg    <= 6'd0;
      len_reg        <= 11'd0;
      seq_reg        <= 32'd0;
      evt_reg        <= 256'd0;
      evt_half_reg   <= 1'b0;
      rx_turn_reg    <= 1'b1;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (pick_rx) begin
            session_reg    <= s_rx_session;
            len_reg        <= s_rx_len;
            seq_reg        <= s_rx_seq;
            beats_left_reg <= rx_beats;
            addr_reg       <= rx_entry + RX_PAYLOAD_OFFSET;
            rx_turn_reg    <= 1'b0;
            state_reg      <= (rx_beats == 7'd0) ? S_HDR_ADDR : S_RX_ADDR;
          end else if (pick_evt) begin
            rx_turn_reg <= 1'b1;
            if (!evt_drop) begin
              evt_reg      <= s_evt_data;
              evt_half_reg <= 1'b0;
              state_reg    <= S_EVT_ADDR;
            end
          end
        end

        S_RX_ADDR: begin
          if (aw_fire) begin
            burst_left_reg <= burst_beats;
            beats_left_reg <= beats_left_reg - {2'd0, burst_beats};
            addr_reg       <= addr_reg + {55'd0, burst_beats, 4'd0};
            state_reg      <= S_RX_DATA;
          end
        end

        S_RX_DATA: begin
          if (w_fire) begin
            burst_left_reg <= burst_left_reg - 5'd1;
            if (burst_left_reg == 5'd1) begin
              state_reg <= S_RX_RESP;
            end
          end
        end

        S_RX_RESP: begin
          if (m_axi_bvalid) begin
            state_reg <= (beats_left_reg == 7'd0) ? S_HDR_ADDR : S_RX_ADDR;
          end
        end

        S_HDR_ADDR: begin
          if (aw_fire) begin
            state_reg <= S_HDR_DATA;
          end
        end

        S_HDR_DATA: begin
          if (w_fire) begin
            state_reg <= S_HDR_RESP;
          end
        end

        S_HDR_RESP: begin
          if (m_axi_bvalid) begin
            rx_prod_reg <= rx_prod_reg + 16'd1;
            state_reg   <= S_IDLE;
          end
        end

        S_EVT_ADDR: begin
          if (aw_fire) begin
            state_reg <= S_EVT_DATA;
          end
        end

        S_EVT_DATA: begin
          if (w_fire) begin
            evt_half_reg <= 1'b1;
            if (evt_half_reg) begin
              state_reg <= S_EVT_RESP;
            end
          end
        end

        S_EVT_RESP: begin
          if (m_axi_bvalid) begin
            evt_prod_reg <= evt_prod_reg + 16'd1;
            state_reg    <= S_IDLE;
          end
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // HEADER OF A RECEIVED ENTRY
  wire [127:0] rx_header = {64'd0, seq_reg, 10'd0, session_reg, 5'd0, len_reg};

  // AXI WRITE
  reg  [ 63:0] aw_addr;
  reg  [  7:0] aw_len;
  always @(*) begin
    case (state_reg)
      S_HDR_ADDR: begin
        aw_addr = rx_entry;
        aw_len  = 8'd0;
      end
      S_EVT_ADDR: begin
        aw_addr = evt_entry;
        aw_len  = 8'd1;
      end
      default: begin
        aw_addr = addr_reg;
        aw_len  = {3'd0, burst_beats - 5'd1};
      end
    endcase
  end

  assign m_axi_awaddr = aw_addr;
  assign m_axi_awlen = aw_len;
  assign m_axi_awvalid = (state_reg == S_RX_ADDR) | (state_reg == S_HDR_ADDR) |
                         (state_reg == S_EVT_ADDR);

  assign m_axi_wvalid = ((state_reg == S_RX_DATA) & s_rx_valid) | (state_reg == S_HDR_DATA) |
                        (state_reg == S_EVT_DATA);
  assign m_axi_wdata = (state_reg == S_RX_DATA) ? s_rx_data :
                       (state_reg == S_HDR_DATA) ? rx_header :
                       evt_half_reg ? evt_reg[255:128] : evt_reg[127:0];
  assign m_axi_wstrb = (state_reg == S_RX_DATA) ? s_rx_keep : 16'hffff;
  assign m_axi_wlast = (state_reg == S_RX_DATA) ? (burst_left_reg == 5'd1) :
                       (state_reg == S_HDR_DATA) ? 1'b1 : evt_half_reg;
  assign m_axi_bready = (state_reg == S_RX_RESP) | (state_reg == S_HDR_RESP) |
                        (state_reg == S_EVT_RESP);

  // SOURCES
  assign s_rx_ready = (state_reg == S_RX_DATA) & m_axi_wready;
  assign s_evt_ready = (state_reg == S_IDLE) & pick_evt;
  assign evt_drop_stb = (state_reg == S_IDLE) & pick_evt & evt_drop;

  assign rx_prod = rx_prod_reg;
  assign evt_prod = evt_prod_reg;

endmodule
