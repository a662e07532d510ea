// Transmit ring reader that fetches host segment descriptors and payload into the retransmit buffer.
module mst_dma_h2c #(
    parameter integer SESSIONS = 64
) (
    input wire clk,
    input wire rst,

    // RING SETTINGS
    input  wire        enable,
    input  wire [63:0] ring_base,
    input  wire [ 4:0] ring_size_log2,
    input  wire [15:0] ring_prod,
    output wire [15:0] ring_cons,

    // AXI READ CHANNELS
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // EFFECTIVE MSS LOOKUP
    output wire [ 5:0] mss_session,
    input  wire [15:0] mss_value,

    // RETRANSMIT BUFFER
    output wire         m_seg_valid,
    input  wire         m_seg_ready,
    output wire [  5:0] m_seg_session,
    output wire [ 10:0] m_seg_len,
    output wire [  7:0] m_seg_flags,
    output wire         m_dat_valid,
    input  wire         m_dat_ready,
    output wire [127:0] m_dat_data,
    output wire         m_dat_last,
    output wire         m_dat_error,

    // COMPLETIONS
    output wire        done_valid,
    input  wire        done_ready,
    output wire [ 5:0] done_session,
    output wire [ 7:0] done_status,
    output wire [15:0] done_index,

    // FINISHED DESCRIPTORS
    output reg       finish_valid,   // a descriptor of a session inside the block finished
    output reg [5:0] finish_session
);

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_DESC_ADDR = 3'd1;
  localparam [2:0] S_DESC_DATA = 3'd2;
  localparam [2:0] S_SEGMENT = 3'd3;
  localparam [2:0] S_PAY_ADDR = 3'd4;
  localparam [2:0] S_PAY_DATA = 3'd5;
  localparam [2:0] S_DONE = 3'd6;

  localparam [7:0] DONE_OK = 8'd0;
  localparam [7:0] DONE_TOO_LONG = 8'd1;
  localparam [7:0] DONE_BAD_DESC = 8'd2;
  localparam [7:0] DONE_BUS_ERROR = 8'd3;

  localparam integer DESC_BYTES_LOG2 = 4;

  reg [2:0] state_reg;
  reg [15:0] cons_reg;
  reg [63:0] addr_reg;  // next payload byte address
  reg [10:0] len_reg;
  reg [5:0] session_reg;
  reg [7:0] flags_reg;
  reg [6:0] beats_left_reg;  // payload beats not yet requested
  reg [6:0] beats_out_reg;  // payload beats not yet received
  reg [7:0] status_reg;
  reg bus_error_reg;

  // DESCRIPTOR FIELDS
  wire [63:0] desc_addr = m_axi_rdata[63:0];
  wire [15:0] desc_len = m_axi_rdata[79:64];
  wire [7:0] desc_session = m_axi_rdata[87:80];
  wire [7:0] desc_flags = m_axi_rdata[95:88];

  wire [15:0] ring_mask = (16'd1 << ring_size_log2) - 16'd1;
  wire [63:0] desc_address = ring_base + {44'd0, cons_reg & ring_mask, {DESC_BYTES_LOG2{1'b0}}};

  wire desc_bad = (desc_len == 16'd0) | (desc_len[15:11] != 5'd0) | (desc_addr[3:0] != 4'd0) |
                  (desc_session >= SESSIONS[7:0]);
  wire [6:0] desc_beats = desc_len[10:4] + {6'd0, desc_len[3:0] != 4'd0};

  // BURST SIZE
  // A burst never crosses a 4 KiB boundary and carries at most 16 beats.
  wire [8:0] beats_to_page = 9'd256 - {1'b0, addr_reg[11:4]};
  wire [4:0] burst_beats = (beats_left_reg >= 7'd16 && beats_to_page >= 9'd16) ? 5'd16 :
                           (beats_to_page < {2'd0, beats_left_reg}) ? beats_to_page[4:0] :
                           beats_left_reg[4:0];

  // SLVERR and DECERR both have bit 1 set.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] read_response = m_axi_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  wire read_error = read_response[1];

  wire too_long = {5'd0, len_reg} > mss_value;

  wire ar_fire = m_axi_arvalid & m_axi_arready;
  wire r_fire = m_axi_rvalid & m_axi_rready;

  // DESCRIPTOR FINISH
  // A descriptor finishes on the edge that its completion record is made, which is the edge the
  // reader enters S_DONE. The record may still wait for the completion queue or be lost to
  // rst_bus, and the descriptor stays finished.
  wire finish_read = (state_reg == S_DESC_DATA) && r_fire && (read_error || desc_bad);
  wire finish_long = (state_reg == S_SEGMENT) && too_long;
  wire finish_payload = (state_reg == S_PAY_DATA) && r_fire && m_axi_rlast &&
      (beats_left_reg == 7'd0);
  wire finish_known = finish_read ? (desc_session < SESSIONS[7:0]) : 1'b1;
  wire finish_now = (finish_read || finish_long || finish_payload) && finish_known;

  always @(posedge clk) begin
    if (rst) begin
      finish_valid <= 1'b0;
    end else begin
      finish_valid <= finish_now;
    end
    finish_session <= finish_read ? desc_session[5:0] : session_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= S_IDLE;
      cons_reg       <= 16'd0;
      addr_reg       <= 64'd0;
      len_reg        <= 11'd0;
      session_reg    <= 6'd0;
      flags_reg      <= 8'd0;
      beats_left_reg <= 7'd0;
      beats_out_reg  <= 7'd0;
      status_reg     <= DONE_OK;
      bus_error_reg  <= 1'b0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (enable && ring_prod != cons_reg) begin
            state_reg <= S_DESC_ADDR;
          end
        end

        S_DESC_ADDR: begin
          if (ar_fire) begin
            state_reg <= S_DESC_DATA;
          end
        end

        S_DESC_DATA: begin
          if (r_fire) begin
            addr_reg       <= desc_addr;
            len_reg        <= desc_len[10:0];
            session_reg    <= desc_session[5:0];
            flags_reg      <= desc_flags;
            beats_left_reg <= desc_beats;
            beats_out_reg  <= desc_beats;
            bus_error_reg  <= 1'b0;
            if (read_error) begin
              status_reg <= DONE_BUS_ERROR;
              state_reg  <= S_DONE;
            end else if (desc_bad) begin
              status_reg <= DONE_BAD_DESC;
              state_reg  <= S_DONE;
            end else begin
              status_reg <= DONE_OK;
              state_reg  <= S_SEGMENT;
            end
          end
        end

        S_SEGMENT: begin
          if (too_long) begin
            status_reg <= DONE_TOO_LONG;
            state_reg  <= S_DONE;
          end else if (m_seg_ready) begin
            state_reg <= S_PAY_ADDR;
          end
        end

        S_PAY_ADDR: begin
          if (ar_fire) begin
            beats_left_reg <= beats_left_reg - {2'd0, burst_beats};
            addr_reg       <= addr_reg + {55'd0, burst_beats, 4'd0};
            state_reg      <= S_PAY_DATA;
          end
        end

        S_PAY_DATA: begin
          if (r_fire) begin
            beats_out_reg <= beats_out_reg - 7'd1;
            if (read_error) begin
              bus_error_reg <= 1'b1;
            end
            if (m_axi_rlast) begin
              state_reg <= (beats_left_reg == 7'd0) ? S_DONE : S_PAY_ADDR;
            end
          end
        end

        S_DONE: begin
          if (done_ready) begin
            cons_reg  <= cons_reg + 16'd1;
            state_reg <= S_IDLE;
          end
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // AXI READ
  assign m_axi_araddr  = (state_reg == S_DESC_ADDR) ? desc_address : addr_reg;
  assign m_axi_arlen   = (state_reg == S_DESC_ADDR) ? 8'd0 : {3'd0, burst_beats - 5'd1};
  assign m_axi_arvalid = (state_reg == S_DESC_ADDR) | (state_reg == S_PAY_ADDR);
  assign m_axi_rready  = (state_reg == S_DESC_DATA) | ((state_reg == S_PAY_DATA) & m_dat_ready);

  // SEGMENT HAND-OVER
  assign mss_session   = session_reg;
  assign m_seg_valid   = (state_reg == S_SEGMENT) & ~too_long;
  assign m_seg_session = session_reg;
  assign m_seg_len     = len_reg;
  assign m_seg_flags   = flags_reg;

  // A beat that came back with an error still goes to the buffer so the segment stays whole.
  // Its error flag makes the buffer drop the segment, and the completion reports the error.
  assign m_dat_valid   = (state_reg == S_PAY_DATA) & m_axi_rvalid;
  assign m_dat_data    = m_axi_rdata;
  assign m_dat_last    = (beats_out_reg == 7'd1);
  assign m_dat_error   = read_error;

  // COMPLETION
  assign done_valid    = (state_reg == S_DONE);
  assign done_session  = session_reg;
  assign done_status   = bus_error_reg ? DONE_BUS_ERROR : status_reg;
  assign done_index    = cons_reg;
  assign ring_cons     = cons_reg;

endmodule
