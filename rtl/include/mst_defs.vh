// Shared widths, field layouts and codes of the order-entry engine.
// Included inside a module body, so every name is a localparam of that module.

/* verilator lint_off UNUSEDPARAM */

// WIDTHS
localparam integer MST_DATA_W        = 64;    // one 25GMII word
localparam integer MST_KEEP_W        = 8;
localparam integer MST_SESSION_W     = 6;
localparam integer MST_SESSIONS      = 64;
localparam integer MST_TMPL_W        = 3;
localparam integer MST_TMPLS         = 8;
localparam integer MST_TAG_W         = 2;
localparam integer MST_SLOTS         = 4;
localparam integer MST_FIELD_W       = 2;
localparam integer MST_FIELDS        = 4;
localparam integer MST_VALUE_W       = 64;
localparam integer MST_ORDER_ID_W    = 16;
localparam integer MST_STATUS_W      = 4;
localparam integer MST_SEQ_W         = 32;
localparam integer MST_PLEN_W        = 9;     // template payload length, 0 to 256
localparam integer MST_PAYLOAD_MAX   = 256;
localparam integer MST_SEGLEN_W      = 11;    // host segment payload, up to 1460
localparam integer MST_WORD_IDX_W    = 8;     // word index inside one frame
localparam integer MST_WIRE_POS_W    = 7;     // byte position inside the header words
localparam integer MST_TIME_W        = 64;    // cycle counter
localparam integer MST_ARM_TIME_W    = 24;    // low cycle-counter bits of an order event's ARM
localparam integer MST_SUM_W         = 16;    // one's-complement sum
localparam integer MST_WND_W         = 16;
localparam integer MST_TSVAL_W       = 32;
localparam integer MST_BLOCK_W       = 11;    // 2,048 retransmit blocks
localparam integer MST_BLOCKS        = 2048;
localparam integer MST_BLOCK_BYTES   = 128;
localparam integer MST_ROW_W         = 256;   // SRAM row of the template and retransmit stores

// AXI
localparam integer MST_AXIL_ADDR_W   = 20;
localparam integer MST_AXIL_DATA_W   = 32;
localparam integer MST_AXI_ADDR_W    = 64;
localparam integer MST_AXI_DATA_W    = 128;
localparam integer MST_AXI_ID_W      = 4;

localparam [1:0] MST_RESP_OKAY       = 2'b00;
localparam [1:0] MST_RESP_SLVERR     = 2'b10;
localparam [1:0] MST_RESP_DECERR     = 2'b11;

// 25GMII CONTROL CHARACTERS
localparam [7:0] MST_MII_IDLE        = 8'h07;
localparam [7:0] MST_MII_START       = 8'hfb;
localparam [7:0] MST_MII_TERM        = 8'hfd;
localparam [7:0] MST_MII_ERROR       = 8'hfe;
localparam [7:0] MST_PREAMBLE        = 8'h55;
localparam [7:0] MST_SFD             = 8'hd5;

// FRAME SIZES (bytes, FCS excluded unless named)
localparam integer MST_ETH_HDR       = 14;
localparam integer MST_VLAN_TAG      = 4;
localparam integer MST_IP_HDR        = 20;
localparam integer MST_TCP_HDR       = 20;
localparam integer MST_TCP_TS_OPT    = 12;    // NOP NOP TS(10)
localparam integer MST_MIN_FRAME     = 60;    // padded length before the FCS
localparam integer MST_MAX_FRAME     = 1518;  // with one VLAN tag, before the FCS

localparam [15:0] MST_ETYPE_IPV4     = 16'h0800;
localparam [15:0] MST_ETYPE_ARP      = 16'h0806;
localparam [15:0] MST_ETYPE_VLAN     = 16'h8100;
localparam [7:0]  MST_IPPROTO_TCP    = 8'd6;

// TCP FLAG BITS (header byte 13)
localparam integer MST_TCP_FIN       = 0;
localparam integer MST_TCP_SYN       = 1;
localparam integer MST_TCP_RST       = 2;
localparam integer MST_TCP_PSH       = 3;
localparam integer MST_TCP_ACK       = 4;

// STRATEGY PORT OPCODES
localparam [1:0] MST_OP_ARM          = 2'd0;
localparam [1:0] MST_OP_FIELD        = 2'd1;
localparam [1:0] MST_OP_CTRL         = 2'd2;

// ORDER STATUS CODES
localparam [3:0] MST_ST_SENT         = 4'd0;   // frame left with a good FCS
localparam [3:0] MST_ST_ABORTED      = 4'd1;   // strategy abort
localparam [3:0] MST_ST_LATE_MISS    = 4'd2;   // field or commit missed its deadline
localparam [3:0] MST_ST_RANGE        = 4'd3;   // late field out of range
localparam [3:0] MST_ST_SESS_RESET   = 4'd4;   // session reset while open
localparam [3:0] MST_ST_REJ_TAG      = 4'd8;   // ARM on a busy tag
localparam [3:0] MST_ST_REJ_SESSION  = 4'd9;   // session not sendable or closing
localparam [3:0] MST_ST_REJ_TEMPLATE = 4'd10;  // template not valid
localparam [3:0] MST_ST_REJ_BLOCKS   = 4'd11;  // order reserve exhausted
localparam [3:0] MST_ST_REJ_WAITING  = 4'd12;  // session already has an order waiting for its window
localparam [3:0] MST_ST_PROTOCOL     = 4'd13;  // FIELD or CTRL without an open order, or unknown field
localparam [3:0] MST_ST_REJ_THROTTLED = 4'd14; // session throttle enabled and out of tokens

// TCP STATES
localparam integer MST_STATE_W       = 4;
localparam [3:0] MST_STATE_CLOSED= 4'd0;
localparam [3:0] MST_STATE_LISTEN= 4'd1;
localparam [3:0] MST_STATE_SYN_SENT= 4'd2;
localparam [3:0] MST_STATE_SYN_RCVD= 4'd3;
localparam [3:0] MST_STATE_ESTABLISHED= 4'd4;
localparam [3:0] MST_STATE_FIN_WAIT_1= 4'd5;
localparam [3:0] MST_STATE_FIN_WAIT_2= 4'd6;
localparam [3:0] MST_STATE_CLOSE_WAIT= 4'd7;
localparam [3:0] MST_STATE_CLOSING= 4'd8;
localparam [3:0] MST_STATE_LAST_ACK= 4'd9;
localparam [3:0] MST_STATE_TIME_WAIT= 4'd10;

// FRAME CLASSES (scheduler priority order)
localparam [1:0] MST_CLASS_ORDER     = 2'd0;
localparam [1:0] MST_CLASS_CTRL      = 2'd1;
localparam [1:0] MST_CLASS_RETX      = 2'd2;
localparam [1:0] MST_CLASS_HOST      = 2'd3;

// CONTROL SEGMENT KINDS (engine requests)
localparam integer MST_CTRL_KINDS    = 8;
localparam integer MST_CTRL_SYN      = 0;
localparam integer MST_CTRL_SYNACK   = 1;
localparam integer MST_CTRL_ACK      = 2;      // pure ACK, window update, challenge ACK
localparam integer MST_CTRL_FIN      = 3;
localparam integer MST_CTRL_RST      = 4;
localparam integer MST_CTRL_PROBE    = 5;      // zero-window probe, SEQ = SND.UNA - 1
localparam integer MST_CTRL_KEEPALIVE = 6;
localparam integer MST_CTRL_ARP      = 7;      // ARP request for the session next hop

// TRANSMIT EVENT KINDS (builder to engine and sequence accounting)
localparam [2:0] MST_TXE_ORDER       = 3'd0;
localparam [2:0] MST_TXE_HOST        = 3'd1;
localparam [2:0] MST_TXE_RETX        = 3'd2;
localparam [2:0] MST_TXE_CTRL        = 3'd3;
localparam [2:0] MST_TXE_BLOCKED     = 3'd4;   // data waits on the peer window, nothing in flight

// SESSION COMMANDS (host)
localparam [2:0] MST_CMD_NONE        = 3'd0;
localparam [2:0] MST_CMD_OPEN        = 3'd1;   // active open
localparam [2:0] MST_CMD_LISTEN      = 3'd2;   // passive open
localparam [2:0] MST_CMD_CLOSE       = 3'd3;
localparam [2:0] MST_CMD_ABORT       = 3'd4;
localparam [2:0] MST_CMD_CREDIT      = 3'd5;   // RX credit return, bytes in the argument

// LATE FIELD KINDS (template descriptor)
localparam [1:0] MST_FK_BIN_BE       = 2'd0;
localparam [1:0] MST_FK_BIN_LE       = 2'd1;
localparam [1:0] MST_FK_ASCII        = 2'd2;

// MESSAGE-RATE THROTTLE
localparam integer MST_THR_COUNT_W   = 10;    // free count and burst, 1 to 1,023
localparam integer MST_THR_PERIOD_W  = 16;    // throttle ticks per token
localparam [1:0] MST_THR_SEL_EN      = 2'd0;  // configuration write selects
localparam [1:0] MST_THR_SEL_BURST   = 2'd1;
localparam [1:0] MST_THR_SEL_PERIOD  = 2'd2;
localparam [1:0] MST_THR_SEL_HOST    = 2'd3;
localparam [9:0] MST_THR_BURST_RESET = 10'd16;
localparam [15:0] MST_THR_PERIOD_RESET = 16'd1000;

// REGISTER REGIONS (AXI4-Lite byte addresses)
localparam [19:0] MST_REG_GLOBAL     = 20'h00000;
localparam [19:0] MST_REG_ARP        = 20'h01000;
localparam [19:0] MST_REG_RX         = 20'h02000;
localparam [19:0] MST_REG_SESSION    = 20'h10000;  // 64 sessions x 256 bytes
localparam [19:0] MST_REG_COMMAND    = 20'h20000;
localparam [19:0] MST_REG_TEMPLATE   = 20'h40000;
localparam [19:0] MST_REG_COUNTER    = 20'h60000;
localparam [19:0] MST_REG_TRACE      = 20'h70000;
localparam [19:0] MST_REG_DMA        = 20'h80000;

/* verilator lint_on UNUSEDPARAM */
