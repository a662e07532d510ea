// Throttle with free outputs, which stands in for mst_order_throttle in the order control proofs.
module mst_order_throttle #(
    parameter integer SESSIONS = 64
) (
    input wire clk,
    input wire rst,

    // CONFIGURATION
    input wire [                15:0] cfg_tick_cycles,
    input wire                        cfg_wr_valid,
    input wire [$clog2(SESSIONS)-1:0] cfg_wr_session,
    input wire [                 1:0] cfg_wr_sel,
    input wire [                15:0] cfg_wr_data,
    input wire                        open_valid,
    input wire [$clog2(SESSIONS)-1:0] open_session,

    // READ-BACK
    input  wire [$clog2(SESSIONS)-1:0] rd_session,
    output wire                        rd_en,
    output wire                        rd_host,
    output wire [                 9:0] rd_burst,
    output wire [                15:0] rd_period,
    output wire [                 9:0] rd_tokens,

    // ARM CHECK
    input  wire                        chk_valid,
    input  wire [                 1:0] chk_tag,
    input  wire [$clog2(SESSIONS)-1:0] chk_session,
    output wire                        chk_throttled,
    input  wire                        chk_take,

    // ORDER ENDS
    input wire [                   3:0] slot_end,
    input wire [                   3:0] slot_end_sent,
    input wire [4*$clog2(SESSIONS)-1:0] slot_session,

    // HOST SEGMENTS
    input  wire [        SESSIONS-1:0] host_pending,
    input  wire [        SESSIONS-1:0] host_behind,
    output wire [        SESSIONS-1:0] host_ok,
    input  wire                        host_take,
    input  wire [$clog2(SESSIONS)-1:0] host_take_session,
    input  wire                        host_return,
    input  wire                        host_spend,
    input  wire [        SESSIONS-1:0] host_served
);

  // FREE OUTPUTS
  // Order control only routes the read-back and host outputs, and its own properties must hold
  // for every answer of the check, so no output is constrained.
  (* anyseq *) wire free_throttled;
  (* anyseq *) wire [SESSIONS-1:0] free_host_ok;
  (* anyseq *) wire [37:0] free_read;

  assign chk_throttled = free_throttled;
  assign host_ok = free_host_ok;
  assign {rd_en, rd_host, rd_burst, rd_period, rd_tokens} = free_read;

endmodule
