// Card-to-host writer of received payload entries and event records, with up to eight write bursts open.
module mst_dma_c2h (
    input wire clk,
    input wire rst,
    input wire rst_bus,

    // RECEIVE RING
    input  wire        rx_enable,
    // The low bits of both bases are below the entry size and taken as 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] rx_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 4:0] rx_size_log2,
    input  wire [15:0] rx_cons,
    output wire [15:0] rx_prod,

    // EVENT RING
    input  wire        evt_enable,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] evt_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 4:0] evt_size_log2,
    input  wire [15:0] evt_cons,
    output wire [15:0] evt_prod,
    output wire        evt_drop_stb,

    // RECEIVED PAYLOAD
    input  wire         s_rx_valid,
    output wire         s_rx_ready,
    input  wire [127:0] s_rx_data,
    input  wire [ 15:0] s_rx_keep,
    // Entries are framed by their length, so the last flag is read by the bound checker only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         s_rx_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  5:0] s_rx_session,
    input  wire [ 10:0] s_rx_len,
    input  wire [ 31:0] s_rx_seq,
    output wire         rx_release,    // the header write of the oldest entry was answered

    // EVENT RECORDS
    input  wire         s_evt_valid,
    output wire         s_evt_ready,
    input  wire [255:0] s_evt_data,
    input  wire [  4:0] s_evt_count,  // records waiting in the source queues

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
    // Bit 1 alone tells SLVERR and DECERR from OKAY, because the DMA asks for no exclusive access.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready
);

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_RX_ADDR = 3'd1;
  localparam [2:0] S_RX_DATA = 3'd2;
  localparam [2:0] S_HDR_ADDR = 3'd3;
  localparam [2:0] S_HDR_DATA = 3'd4;
  localparam [2:0] S_EVT_ADDR = 3'd5;
  localparam [2:0] S_EVT_DATA = 3'd6;

  // Kinds of open burst
  localparam [1:0] K_PAYLOAD = 2'd0;
  localparam [1:0] K_PAYLOAD_LAST = 2'd1;
  localparam [1:0] K_HEADER = 2'd2;
  localparam [1:0] K_EVENT = 2'd3;

  localparam integer RX_ENTRY_LOG2 = 11;  // 2 KiB per received segment
  localparam integer EVT_ENTRY_LOG2 = 5;  // 32 bytes per event record
  localparam [10:0] RX_PAYLOAD_OFFSET = 11'd16;
  localparam [10:0] RX_SECOND_BURST = 11'd272;  // payload offset of the second burst
  localparam integer OPEN_LOG2 = 3;  // eight write bursts open
  localparam integer PENDING_LOG2 = 3;  // eight entries between payload and header
  localparam [3:0] RECORDS_MAX = 4'd8;  // records in one burst, 256 bytes
  localparam [6:0] PAGE_RECORDS = 7'd127;  // last record slot of a 4 KiB page
  localparam [4:0] PAYLOAD_BURST = 5'd16;  // beats in a full payload burst
  localparam [6:0] EVT_HOLD_CYCLES = 7'd96;  // longest wait for a burst to fill

  reg [2:0] state_reg;
  reg rx_turn_reg;  // payload bursts and event bursts take turns

  // RING INDICES
  reg [15:0] rx_tail_reg;  // entries whose payload has started
  reg [15:0] rx_hdr_reg;  // entries whose header has been issued
  reg [15:0] rx_prod_reg;  // entries whose header has been answered
  reg [15:0] evt_tail_reg;  // records issued
  reg [15:0] evt_prod_reg;  // records answered

  // BURST ON THE ADDRESS AND DATA CHANNELS
  reg [63:0] aw_addr_reg;
  reg [7:0] aw_len_reg;
  reg [1:0] aw_kind_reg;
  reg [3:0] aw_records_reg;
  reg [4:0] burst_left_reg;
  reg [127:0] hdr_data_reg;
  reg [255:0] evt_reg;
  reg evt_half_reg;
  reg [3:0] records_left_reg;

  // ENTRY WHOSE PAYLOAD IS BEING WRITTEN
  reg entry_open_reg;
  reg [63:0] entry_addr_reg;  // next payload burst
  reg [6:0] entry_beats_reg;  // payload beats not yet issued

  // OPEN BURSTS, OLDEST FIRST
  reg [1:0] open_kind_reg[0:(1<<OPEN_LOG2)-1];
  reg [3:0] open_records_reg[0:(1<<OPEN_LOG2)-1];
  reg [OPEN_LOG2:0] open_wr_reg;
  reg [OPEN_LOG2:0] open_rd_reg;

  // HEADERS WAITING FOR THEIR PAYLOAD RESPONSES
  reg [10:0] pend_len_reg[0:(1<<PENDING_LOG2)-1];
  reg [5:0] pend_session_reg[0:(1<<PENDING_LOG2)-1];
  reg [31:0] pend_seq_reg[0:(1<<PENDING_LOG2)-1];
  reg pend_error_reg[0:(1<<PENDING_LOG2)-1];
  reg [PENDING_LOG2:0] pend_done_reg;  // entries whose payload is answered
  reg payload_error_reg;  // error seen on the oldest unanswered entry

  reg [3:0] evt_room_reg;  // records that fit before a page end, the wrap or a full ring
  reg [6:0] evt_hold_reg;  // cycles that records have waited since the last event burst

  // Ring addresses and full flags are registered. The tail indices move only on the choice of a
  // burst, and the next choice comes three edges later at the earliest. A consumer index moves
  // on a register write, so a record is held rather than dropped in the cycle after it moves.
  reg rx_full_reg;
  reg evt_full_reg;
  reg [15:0] evt_cons_seen_reg;  // consumer index behind evt_full_reg
  reg [63:0] rx_first_addr_reg;
  reg [63:0] rx_second_addr_reg;
  reg [63:0] rx_hdr_addr_reg;
  reg [63:0] evt_addr_reg;
  reg [36:0] rx_base_carry_reg;  // rx_base[63:27] + 1
  reg [42:0] evt_base_carry_reg;  // evt_base[63:21] + 1

  wire writer_rst = rst | rst_bus;

  // RING STATE
  wire [15:0] rx_mask = (16'd1 << rx_size_log2) - 16'd1;
  wire [15:0] evt_mask = (16'd1 << evt_size_log2) - 16'd1;
  wire [15:0] rx_used = rx_tail_reg - rx_cons;
  wire [15:0] evt_used = evt_tail_reg - evt_cons;
  wire rx_full_next = rx_used > rx_mask;
  wire evt_full_next = evt_used > evt_mask;

  wire [15:0] rx_new_slot = rx_tail_reg & rx_mask;
  wire [15:0] rx_hdr_slot = rx_hdr_reg & rx_mask;
  wire [15:0] evt_slot = evt_tail_reg & evt_mask;
  // RING ADDRESSES
  // The ring bases are aligned to an entry, so their low bits are taken as 0. The slot is added
  // to the next 16 bits, and the carry out picks the upper bits or their registered increment,
  // which keeps a 64-bit carry chain off the path from the ring size.
  wire [16:0] rx_new_low = {1'b0, rx_base[26:11]} + {1'b0, rx_new_slot};
  wire [16:0] rx_hdr_low = {1'b0, rx_base[26:11]} + {1'b0, rx_hdr_slot};
  wire [16:0] evt_low = {1'b0, evt_base[20:5]} + {1'b0, evt_slot};
  wire [36:0] rx_new_high = rx_new_low[16] ? rx_base_carry_reg : rx_base[63:27];
  wire [36:0] rx_hdr_high = rx_hdr_low[16] ? rx_base_carry_reg : rx_base[63:27];
  wire [42:0] evt_high = evt_low[16] ? evt_base_carry_reg : evt_base[63:21];
  wire [63:0] rx_first_addr_next = {rx_new_high, rx_new_low[15:0], RX_PAYLOAD_OFFSET};
  wire [63:0] rx_second_addr_next = {rx_new_high, rx_new_low[15:0], RX_SECOND_BURST};
  wire [63:0] rx_hdr_addr_next = {rx_hdr_high, rx_hdr_low[15:0], {RX_ENTRY_LOG2{1'b0}}};
  wire [63:0] evt_addr_next = {evt_high, evt_low[15:0], {EVT_ENTRY_LOG2{1'b0}}};

  // Payload bursts stay inside their 2 KiB entry, so the step of 256 bytes changes bits 10:8 only.
  wire [63:0] entry_addr_step = {
    entry_addr_reg[63:11], entry_addr_reg[10:8] + 3'd1, entry_addr_reg[7:0]
  };

  // EVENT BURST ROOM
  // The base is 32-byte aligned, so a record never straddles a page and only bits 11:5 of
  // its address decide how many records are left in the page.
  wire [6:0] page_slot = evt_base[11:5] + evt_slot[6:0];
  wire [6:0] page_left = PAGE_RECORDS - page_slot;  // records after this one in the page
  wire [15:0] wrap_left = evt_mask - evt_slot;  // records after this one in the ring
  wire [15:0] free_slots = evt_mask - evt_used;  // one less than the free slots
  wire [3:0] page_room = (page_left >= 7'd7) ? RECORDS_MAX : {1'b0, page_left[2:0]} + 4'd1;
  wire [3:0] wrap_room = (wrap_left >= 16'd7) ? RECORDS_MAX : {1'b0, wrap_left[2:0]} + 4'd1;
  wire [3:0] free_room = evt_full_next ? 4'd0 :
                         (free_slots >= 16'd7) ? RECORDS_MAX : {1'b0, free_slots[2:0]} + 4'd1;
  wire [3:0] page_wrap_room = (page_room < wrap_room) ? page_room : wrap_room;
  wire [3:0] evt_room_next = (free_room < page_wrap_room) ? free_room : page_wrap_room;

  // OPEN BURSTS
  wire [OPEN_LOG2:0] open_count = open_wr_reg - open_rd_reg;
  wire slot_free = ~open_count[OPEN_LOG2];
  wire [OPEN_LOG2-1:0] open_head = open_rd_reg[OPEN_LOG2-1:0];
  wire [1:0] answered_kind = open_kind_reg[open_head];
  wire [3:0] answered_records = open_records_reg[open_head];
  wire b_fire = m_axi_bvalid & m_axi_bready;
  wire b_error = m_axi_bresp[1];  // SLVERR and DECERR

  // PENDING HEADERS
  // Entries are started at the tail index and their headers issued at the header index, so the
  // low bits of those two index the pending fields.
  wire [PENDING_LOG2:0] pend_wr = rx_tail_reg[PENDING_LOG2:0];
  wire [PENDING_LOG2:0] pend_rd = rx_hdr_reg[PENDING_LOG2:0];
  wire [PENDING_LOG2:0] pend_count = pend_wr - pend_rd;
  wire pend_full = pend_count[PENDING_LOG2];
  wire hdr_ready = pend_rd != pend_done_reg;
  wire [PENDING_LOG2-1:0] pend_head = pend_rd[PENDING_LOG2-1:0];
  wire [127:0] hdr_next = {
    64'd0,
    pend_seq_reg[pend_head],
    7'd0,
    pend_error_reg[pend_head],
    2'd0,
    pend_session_reg[pend_head],
    5'd0,
    pend_len_reg[pend_head]
  };

  // CHOICE OF THE NEXT BURST
  // Records waiting can only grow until this writer takes them, so all of a burst are there.
  wire [4:0] evt_waiting = s_evt_count;
  wire [3:0] burst_records = ({1'b0, evt_room_reg} < evt_waiting) ? evt_room_reg : evt_waiting[3:0];

  wire [6:0] rx_beats = s_rx_len[10:4] + {6'd0, s_rx_len[3:0] != 4'd0};
  wire rx_start = s_rx_valid & rx_enable & ~rx_full_reg & ~pend_full;
  wire rx_go = slot_free & (entry_open_reg | rx_start);
  wire hdr_go = slot_free & hdr_ready;
  wire evt_cons_moved = evt_cons != evt_cons_seen_reg;
  wire evt_drop = s_evt_valid & (~evt_enable | (evt_full_reg & ~evt_cons_moved));

  // A part-filled event burst waits while other bursts are open, so that a slot freed by a
  // response is not spent on one record while more are on their way. Without the hold, a long
  // round trip settles into eight bursts of one record each and the order records overflow.
  wire evt_full_burst = burst_records == evt_room_reg;
  wire evt_timely = evt_full_burst | (open_count == {(OPEN_LOG2 + 1) {1'b0}}) |
                    (evt_hold_reg == EVT_HOLD_CYCLES);
  wire evt_go = slot_free & s_evt_valid & evt_enable & (evt_room_reg != 4'd0) & evt_timely;

  wire evt_want = evt_drop | evt_go;
  wire idle = state_reg == S_IDLE;
  wire pick_hdr = idle & hdr_go;
  wire pick_rx = idle & ~hdr_go & rx_go & (rx_turn_reg | ~evt_want);
  wire pick_evt = idle & ~hdr_go & evt_want & ~pick_rx;

  // PAYLOAD BURST
  wire [63:0] payload_addr = entry_open_reg ? entry_addr_reg : rx_first_addr_reg;
  wire [63:0] payload_addr_next = entry_open_reg ? entry_addr_step : rx_second_addr_reg;
  wire [6:0] payload_beats = entry_open_reg ? entry_beats_reg : rx_beats;
  wire payload_last = payload_beats <= {2'd0, PAYLOAD_BURST};
  wire [4:0] burst_beats = payload_last ? payload_beats[4:0] : PAYLOAD_BURST;

  wire aw_fire = m_axi_awvalid & m_axi_awready;
  wire w_fire = m_axi_wvalid & m_axi_wready;
  wire evt_record_done = (state_reg == S_EVT_DATA) & w_fire & evt_half_reg;
  wire evt_next = evt_record_done & (records_left_reg != 4'd1);

  // BURST SEQUENCE
  always @(posedge clk) begin
    if (writer_rst) begin
      state_reg          <= S_IDLE;
      rx_turn_reg        <= 1'b1;
      rx_tail_reg        <= 16'd0;
      rx_hdr_reg         <= 16'd0;
      evt_tail_reg       <= 16'd0;
      aw_addr_reg        <= 64'd0;
      aw_len_reg         <= 8'd0;
      aw_kind_reg        <= K_PAYLOAD;
      aw_records_reg     <= 4'd0;
      burst_left_reg     <= 5'd0;
      hdr_data_reg       <= 128'd0;
      evt_reg            <= 256'd0;
      evt_half_reg       <= 1'b0;
      records_left_reg   <= 4'd0;
      entry_open_reg     <= 1'b0;
      entry_addr_reg     <= 64'd0;
      entry_beats_reg    <= 7'd0;
      evt_room_reg       <= 4'd0;
      evt_hold_reg       <= 7'd0;
      rx_full_reg        <= 1'b1;
      evt_full_reg       <= 1'b1;
      evt_cons_seen_reg  <= 16'd0;
      rx_first_addr_reg  <= 64'd0;
      rx_second_addr_reg <= 64'd0;
      rx_hdr_addr_reg    <= 64'd0;
      evt_addr_reg       <= 64'd0;
      rx_base_carry_reg  <= 37'd0;
      evt_base_carry_reg <= 43'd0;
    end else begin
      evt_room_reg       <= evt_room_next;
      rx_full_reg        <= rx_full_next;
      evt_full_reg       <= evt_full_next;
      evt_cons_seen_reg  <= evt_cons;
      rx_first_addr_reg  <= rx_first_addr_next;
      rx_second_addr_reg <= rx_second_addr_next;
      rx_hdr_addr_reg    <= rx_hdr_addr_next;
      evt_addr_reg       <= evt_addr_next;
      rx_base_carry_reg  <= rx_base[63:27] + 37'd1;
      evt_base_carry_reg <= evt_base[63:21] + 43'd1;

      if (!s_evt_valid || (pick_evt && evt_go)) begin
        evt_hold_reg <= 7'd0;
      end else if (evt_hold_reg != EVT_HOLD_CYCLES) begin
        evt_hold_reg <= evt_hold_reg + 7'd1;
      end

      case (state_reg)
        S_IDLE: begin
          if (pick_hdr) begin
            aw_addr_reg  <= rx_hdr_addr_reg;
            aw_len_reg   <= 8'd0;
            aw_kind_reg  <= K_HEADER;
            hdr_data_reg <= hdr_next;
            rx_hdr_reg   <= rx_hdr_reg + 16'd1;
            state_reg    <= S_HDR_ADDR;
          end else if (pick_rx) begin
            aw_addr_reg     <= payload_addr;
            aw_len_reg      <= {3'd0, burst_beats - 5'd1};
            aw_kind_reg     <= payload_last ? K_PAYLOAD_LAST : K_PAYLOAD;
            burst_left_reg  <= burst_beats;
            entry_open_reg  <= ~payload_last;
            entry_addr_reg  <= payload_addr_next;
            entry_beats_reg <= payload_beats - {2'd0, burst_beats};
            rx_turn_reg     <= 1'b0;
            if (!entry_open_reg) begin
              rx_tail_reg <= rx_tail_reg + 16'd1;
            end
            state_reg <= S_RX_ADDR;
          end else if (pick_evt) begin
            rx_turn_reg <= 1'b1;
            if (evt_go) begin
              aw_addr_reg      <= evt_addr_reg;
              aw_len_reg       <= {3'd0, burst_records, 1'b0} - 8'd1;
              aw_kind_reg      <= K_EVENT;
              aw_records_reg   <= burst_records;
              records_left_reg <= burst_records;
              evt_tail_reg     <= evt_tail_reg + {12'd0, burst_records};
              evt_reg          <= s_evt_data;
              evt_half_reg     <= 1'b0;
              state_reg        <= S_EVT_ADDR;
            end
          end
        end

        S_RX_ADDR: begin
          if (aw_fire) begin
            state_reg <= S_RX_DATA;
          end
        end

        S_RX_DATA: begin
          if (w_fire) begin
            burst_left_reg <= burst_left_reg - 5'd1;
            if (burst_left_reg == 5'd1) begin
              state_reg <= S_IDLE;
            end
          end
        end

        S_HDR_ADDR: begin
          if (aw_fire) begin
            state_reg <= S_HDR_DATA;
          end
        end

        S_HDR_DATA: begin
          if (w_fire) begin
            state_reg <= S_IDLE;
          end
        end

        S_EVT_ADDR: begin
          if (aw_fire) begin
            state_reg <= S_EVT_DATA;
          end
        end

        S_EVT_DATA: begin
          if (w_fire) begin
            evt_half_reg <= ~evt_half_reg;
            if (evt_next) begin
              evt_reg          <= s_evt_data;
              records_left_reg <= records_left_reg - 4'd1;
            end else if (evt_record_done) begin
              state_reg <= S_IDLE;
            end
          end
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // PENDING HEADER FIELDS
  always @(posedge clk) begin
    if (pick_rx && !entry_open_reg) begin
      pend_len_reg[pend_wr[PENDING_LOG2-1:0]]     <= s_rx_len;
      pend_session_reg[pend_wr[PENDING_LOG2-1:0]] <= s_rx_session;
      pend_seq_reg[pend_wr[PENDING_LOG2-1:0]]     <= s_rx_seq;
    end
    if (b_fire && answered_kind == K_PAYLOAD_LAST) begin
      pend_error_reg[pend_done_reg[PENDING_LOG2-1:0]] <= payload_error_reg | b_error;
    end
  end

  // OPEN BURST QUEUE
  always @(posedge clk) begin
    if (aw_fire) begin
      open_kind_reg[open_wr_reg[OPEN_LOG2-1:0]]    <= aw_kind_reg;
      open_records_reg[open_wr_reg[OPEN_LOG2-1:0]] <= aw_records_reg;
    end
  end

  // RESPONSES, IN ISSUE ORDER
  always @(posedge clk) begin
    if (writer_rst) begin
      open_wr_reg       <= {(OPEN_LOG2 + 1) {1'b0}};
      open_rd_reg       <= {(OPEN_LOG2 + 1) {1'b0}};
      pend_done_reg     <= {(PENDING_LOG2 + 1) {1'b0}};
      payload_error_reg <= 1'b0;
      rx_prod_reg       <= 16'd0;
      evt_prod_reg      <= 16'd0;
    end else begin
      if (aw_fire) begin
        open_wr_reg <= open_wr_reg + 1'b1;
      end

      if (b_fire) begin
        open_rd_reg <= open_rd_reg + 1'b1;
        case (answered_kind)
          K_PAYLOAD: payload_error_reg <= payload_error_reg | b_error;
          K_PAYLOAD_LAST: begin
            payload_error_reg <= 1'b0;
            pend_done_reg     <= pend_done_reg + 1'b1;
          end
          K_HEADER:  rx_prod_reg <= rx_prod_reg + 16'd1;
          default:   evt_prod_reg <= evt_prod_reg + {12'd0, answered_records};
        endcase
      end
    end
  end

  // AXI WRITE
  wire evt_data_state = state_reg == S_EVT_DATA;
  wire rx_data_state = state_reg == S_RX_DATA;
  wire hdr_data_state = state_reg == S_HDR_DATA;

  assign m_axi_awaddr = aw_addr_reg;
  assign m_axi_awlen = aw_len_reg;
  assign m_axi_awvalid = (state_reg == S_RX_ADDR) | (state_reg == S_HDR_ADDR) |
                         (state_reg == S_EVT_ADDR);

  assign m_axi_wvalid = (rx_data_state & s_rx_valid) | hdr_data_state | evt_data_state;
  assign m_axi_wdata = rx_data_state ? s_rx_data : hdr_data_state ? hdr_data_reg :
                       evt_half_reg ? evt_reg[255:128] : evt_reg[127:0];
  assign m_axi_wstrb = rx_data_state ? s_rx_keep : 16'hffff;
  assign m_axi_wlast = rx_data_state ? (burst_left_reg == 5'd1) :
                       hdr_data_state | (evt_half_reg & (records_left_reg == 4'd1));
  assign m_axi_bready = open_count != {(OPEN_LOG2 + 1) {1'b0}};

  // SOURCES
  assign s_rx_ready = rx_data_state & m_axi_wready;
  assign s_evt_ready = pick_evt | evt_next;
  assign evt_drop_stb = pick_evt & ~evt_go;

  // The RX FIFO releases an entry on the edge that RX_PROD covers it.
  assign rx_release = b_fire & (answered_kind == K_HEADER) & ~writer_rst;

  assign rx_prod = rx_prod_reg;
  assign evt_prod = evt_prod_reg;

endmodule
