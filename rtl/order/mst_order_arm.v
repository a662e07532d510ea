// ARM decision for the slot whose template metadata has just been read.
module mst_order_arm (
    // SLOTS
    input wire [ 3:0] slot_arming,
    input wire [ 3:0] slot_live,
    input wire [23:0] session,       // slot i in bits 6i+5:6i
    input wire [ 3:0] wnd_wait,
    input wire        thr_throttled, // the arming slot's session has no token

    // SESSION STATE
    input wire [63:0] eng_sendable,
    input wire        eng_reset_stb,
    input wire [ 5:0] eng_reset_session,

    // TEMPLATE METADATA AND BLOCKS
    input  wire       tpl_meta_valid,
    input  wire [8:0] tpl_meta_len,
    output wire       ord_rsv_req,
    output wire [1:0] ord_rsv_count,
    input  wire       rtb_rsv_ok,

    // DECISION
    output reg        arming_any,
    output reg  [1:0] arming_tag,
    output reg  [5:0] arming_session,
    output wire       arm_ok,
    output reg  [3:0] arm_code,
    output wire [1:0] arm_blocks
);

  `include "mst_defs.vh"

  localparam integer SLOTS = MST_SLOTS;
  localparam [8:0] ONE_BLOCK_BYTES = 9'd128;

  // ARMING SLOT
  // At most one slot is ARMING, because it resolves on the edge after its ARM.
  integer i;
  always @(*) begin
    arming_any = 1'b0;
    arming_tag = 2'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (slot_arming[i]) begin
        arming_any = 1'b1;
        arming_tag = i[1:0];
      end
    end
  end

  always @(*) begin
    arming_session = {MST_SESSION_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (arming_tag == i[1:0]) arming_session = session[i*MST_SESSION_W+:MST_SESSION_W];
    end
  end

  wire arming_reset = eng_reset_stb && eng_reset_session == arming_session;

  reg  arming_waiting;
  always @(*) begin
    arming_waiting = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (slot_live[i] && i[1:0] != arming_tag &&
          session[i*MST_SESSION_W+:MST_SESSION_W] == arming_session && wnd_wait[i]) begin
        arming_waiting = 1'b1;
      end
    end
  end

  // CHECKS
  wire arm_checks_ok = arming_any && !arming_reset && eng_sendable[arming_session] &&
      tpl_meta_valid && !arming_waiting && !thr_throttled;
  assign arm_blocks = (tpl_meta_len > ONE_BLOCK_BYTES) ? 2'd2 : 2'd1;
  assign arm_ok = arm_checks_ok && rtb_rsv_ok;

  always @(*) begin
    if (arming_reset) arm_code = MST_ST_SESS_RESET;
    else if (!eng_sendable[arming_session]) arm_code = MST_ST_REJ_SESSION;
    else if (!tpl_meta_valid) arm_code = MST_ST_REJ_TEMPLATE;
    else if (arming_waiting) arm_code = MST_ST_REJ_WAITING;
    else if (thr_throttled) arm_code = MST_ST_REJ_THROTTLED;
    else arm_code = MST_ST_REJ_BLOCKS;
  end

  assign ord_rsv_req   = arm_checks_ok;
  assign ord_rsv_count = arm_blocks;

endmodule
