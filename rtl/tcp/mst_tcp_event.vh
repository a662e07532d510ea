// Field layout of the event bus of the session engine.
// Included inside a module body that defines SESSION_W and HANDLE_W.

/* verilator lint_off UNUSEDPARAM */

// EVENT FIELDS (offset)
localparam integer EVB_TYPE         = 0;
localparam integer EVB_SESSION      = EVB_TYPE + 2;
localparam integer EVB_SEQ          = EVB_SESSION + SESSION_W;
localparam integer EVB_ACK          = EVB_SEQ + 32;
localparam integer EVB_FLAGS        = EVB_ACK + 32;
localparam integer EVB_WND          = EVB_FLAGS + 8;
localparam integer EVB_LEN          = EVB_WND + 16;
localparam integer EVB_KIND         = EVB_LEN + 11;
localparam integer EVB_CTRL         = EVB_KIND + 3;
localparam integer EVB_GOOD         = EVB_CTRL + 3;
localparam integer EVB_MSS_V        = EVB_GOOD + 1;
localparam integer EVB_MSS          = EVB_MSS_V + 1;
localparam integer EVB_WS_V         = EVB_MSS + 16;
localparam integer EVB_WS           = EVB_WS_V + 1;
localparam integer EVB_TS_V         = EVB_WS + 4;
localparam integer EVB_TSVAL        = EVB_TS_V + 1;
localparam integer EVB_HANDLE       = EVB_TSVAL + 32;
localparam integer EVB_W            = EVB_HANDLE + HANDLE_W;

/* verilator lint_on UNUSEDPARAM */
