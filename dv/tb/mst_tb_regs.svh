// GLOBAL
localparam [19:0] REG_ID             = MST_REG_GLOBAL + 20'h000;
localparam [19:0] REG_BUILD          = MST_REG_GLOBAL + 20'h008;
localparam [19:0] REG_CONTROL        = MST_REG_GLOBAL + 20'h00c;   // transmit enable 0, receive enable 1
localparam [19:0] REG_LOCAL_MAC_LO   = MST_REG_GLOBAL + 20'h010;
localparam [19:0] REG_LOCAL_MAC_HI   = MST_REG_GLOBAL + 20'h014;
localparam [19:0] REG_LOCAL_IP       = MST_REG_GLOBAL + 20'h018;
localparam [19:0] REG_TICK_CYCLES    = MST_REG_GLOBAL + 20'h01c;
localparam [19:0] REG_TS_PRESCALE    = MST_REG_GLOBAL + 20'h020;
localparam [19:0] REG_RTO_INIT       = MST_REG_GLOBAL + 20'h024;
localparam [19:0] REG_RTO_MIN        = MST_REG_GLOBAL + 20'h028;
localparam [19:0] REG_RTO_MAX        = MST_REG_GLOBAL + 20'h02c;
localparam [19:0] REG_DELACK_TICKS   = MST_REG_GLOBAL + 20'h030;
localparam [19:0] REG_KEEPALIVE_IDLE = MST_REG_GLOBAL + 20'h034;
localparam [19:0] REG_STARVE_LIMIT   = MST_REG_GLOBAL + 20'h040;
localparam [19:0] REG_ORDER_RESERVE  = MST_REG_GLOBAL + 20'h044;
localparam [19:0] REG_IRQ_STATUS     = MST_REG_GLOBAL + 20'h048;
localparam [19:0] REG_IRQ_MASK       = MST_REG_GLOBAL + 20'h04c;
localparam [31:0] ID_VALUE           = 32'h4d53_5430;

// ARP CACHE (8 entries of 16 bytes)
localparam [19:0] REG_ARP_IP         = MST_REG_ARP + 20'h0;
localparam [19:0] REG_ARP_MAC_LO     = MST_REG_ARP + 20'h4;
localparam [19:0] REG_ARP_MAC_HI     = MST_REG_ARP + 20'h8;
localparam [19:0] REG_ARP_VALID      = MST_REG_ARP + 20'hc;

// SESSION (256 bytes each)
localparam [19:0] REG_S_PEER_IP      = 20'h00;
localparam [19:0] REG_S_PORTS        = 20'h04;   // peer port 31:16, local port 15:0
localparam [19:0] REG_S_VLAN         = 20'h08;   // present 16, TCI 15:0
localparam [19:0] REG_S_OPTIONS      = 20'h0c;   // timestamps 20, window scale 19:16, MSS 15:0
localparam [19:0] REG_S_MODE         = 20'h10;   // speculative 0
localparam [19:0] REG_S_QUOTA        = 20'h14;
localparam [19:0] REG_S_NEXT_HOP     = 20'h18;
localparam [19:0] REG_S_MATCH        = 20'h1c;
localparam [19:0] REG_S_STATE        = 20'h40;
localparam [19:0] REG_S_SND_UNA      = 20'h44;
localparam [19:0] REG_S_RCV_NXT      = 20'h48;
localparam [19:0] REG_S_SND_WND      = 20'h4c;
localparam [19:0] REG_S_SRTT         = 20'h54;
localparam [19:0] REG_S_RTO          = 20'h58;
localparam integer SESSION_STRIDE    = 256;

// SESSION COMMANDS
localparam [19:0] REG_CMD            = MST_REG_COMMAND + 20'h0;   // command 2:0, session 13:8, ISS given 16
localparam [19:0] REG_CMD_ARG        = MST_REG_COMMAND + 20'h4;

// TEMPLATE WINDOW
localparam [19:0] REG_T_SELECT       = MST_REG_TEMPLATE + 20'h000;  // session x 8 + template
localparam [19:0] REG_T_CMD          = MST_REG_TEMPLATE + 20'h004;  // 1 commit, 2 invalidate
localparam [19:0] REG_T_STATUS       = MST_REG_TEMPLATE + 20'h008;  // valid 0, held 1, code 7:4, refused 8
localparam [19:0] REG_T_LEN          = MST_REG_TEMPLATE + 20'h00c;
localparam [19:0] REG_T_BODYLEN      = MST_REG_TEMPLATE + 20'h010;  // enable 31, digits 9:8, offset 7:0
localparam [19:0] REG_T_TRAILER      = MST_REG_TEMPLATE + 20'h014;  // enable 31, first digit 7:0
localparam [19:0] REG_T_BALANCE      = MST_REG_TEMPLATE + 20'h018;  // enable 31, offset 7:0
localparam [19:0] REG_T_FIELD        = MST_REG_TEMPLATE + 20'h020;  // 16 bytes per field
localparam [19:0] REG_T_PAYLOAD      = MST_REG_TEMPLATE + 20'h100;
localparam [31:0] T_CMD_COMMIT       = 32'd1;
localparam [31:0] T_CMD_INVALIDATE   = 32'd2;

// DMA
localparam [19:0] REG_DMA_CONTROL    = MST_REG_DMA + 20'h000;
localparam [19:0] REG_DMA_STATUS     = MST_REG_DMA + 20'h004;
localparam [19:0] REG_EVENT_BASE_LO  = MST_REG_DMA + 20'h050;
localparam [19:0] REG_EVENT_BASE_HI  = MST_REG_DMA + 20'h054;
localparam [19:0] REG_EVENT_SIZE     = MST_REG_DMA + 20'h058;
localparam [19:0] REG_EVENT_PROD     = MST_REG_DMA + 20'h05c;
localparam [19:0] REG_EVENT_CONS     = MST_REG_DMA + 20'h060;
