// TCP option walker that takes two options a cycle from a captured option area.
module mst_rx_tcp_opts (
    input wire clk,
    input wire rst,

    // OPTION AREA IN
    input  wire         s_valid,
    output wire         s_ready,
    input  wire [319:0] s_area,   // option byte 0 in bits 7:0
    input  wire [  5:0] s_length, // option bytes, 0 to 40

    // RESULT
    output wire        done,
    output wire        malformed,
    output wire        mss_valid,
    output wire [15:0] mss,
    output wire        ws_valid,
    output wire [ 3:0] ws,
    output wire        ts_valid,
    output wire [31:0] tsval,
    output wire [31:0] tsecr
);

  localparam integer AREA_BYTES = 40;
  localparam integer AREA_W = AREA_BYTES * 8;
  localparam integer POS_W = 9;
  localparam integer WINDOW_W = 80;

  localparam [7:0] KIND_EOL = 8'd0;
  localparam [7:0] KIND_NOP = 8'd1;
  localparam [7:0] KIND_MSS = 8'd2;
  localparam [7:0] KIND_WS = 8'd3;
  localparam [7:0] KIND_SACK_OK = 8'd4;
  localparam [7:0] KIND_SACK = 8'd5;
  localparam [7:0] KIND_TS = 8'd8;
  localparam [7:0] WS_MAX = 8'd14;

  // WALKER STATE
  reg                      busy_reg;
  reg     [    AREA_W-1:0] area_reg;
  reg     [     POS_W-1:0] length_reg;
  reg     [     POS_W-1:0] cursor_reg;
  reg                      done_reg;
  reg                      malformed_reg;
  reg                      mss_valid_reg;
  reg     [          15:0] mss_reg;
  reg                      ws_valid_reg;
  reg     [           3:0] ws_reg;
  reg                      ts_valid_reg;
  reg     [          31:0] tsval_reg;
  reg     [          31:0] tsecr_reg;

  // NON-NOP POSITIONS
  // The mask is taken from the input when the area is loaded, which keeps
  // the byte compares out of the two chained steps.
  reg     [AREA_BYTES-1:0] not_nop_next;
  reg     [AREA_BYTES-1:0] not_nop;
  integer                  position;

  always @(*) begin
    for (position = 0; position < AREA_BYTES; position = position + 1) begin
      not_nop_next[position] = (s_area[position*8+:8] != KIND_NOP) && (position < s_length);
    end
  end

  always @(posedge clk) begin
    if (!busy_reg && s_valid) begin
      not_nop <= not_nop_next;
    end
  end

  // ONE OPTION STEP
  // Runs of NOP are skipped in the same step as the option that follows them,
  // so every step consumes at least two bytes or ends the walk.
  function automatic [POS_W+3+WINDOW_W-9:0] walk_step(
      input [POS_W-1:0] cursor, input [AREA_BYTES-1:0] candidates, input [AREA_W-1:0] area,
      input [POS_W-1:0] length);
    reg     [     AREA_BYTES-1:0] remaining;
    reg     [          POS_W-1:0] start;
    reg                           found;
    reg     [       WINDOW_W-1:0] window;
    reg     [                7:0] kind;
    reg     [                7:0] option_length;
    reg     [          POS_W-1:0] next_cursor;
    reg                           finished;
    reg                           bad;
    reg     [AREA_W+WINDOW_W-1:0] padded;
    integer                       index;
    begin
      for (index = 0; index < AREA_BYTES; index = index + 1) begin
        remaining[index] = candidates[index] && (index >= cursor);
      end
      found = 1'b0;
      start = {POS_W{1'b0}};
      for (index = AREA_BYTES - 1; index >= 0; index = index - 1) begin
        if (remaining[index]) begin
          found = 1'b1;
          start = index[POS_W-1:0];
        end
      end
      padded = {{WINDOW_W{1'b0}}, area};
      window = padded[{start[5:0], 3'b000}+:WINDOW_W];
      kind = window[7:0];
      option_length = window[15:8];
      next_cursor = start + {1'b0, option_length};
      finished = 1'b0;
      bad = 1'b0;
      if (!found || kind == KIND_EOL) begin
        finished = 1'b1;
      end else if (start + 1'b1 >= length || option_length < 8'd2 || next_cursor > length) begin
        finished = 1'b1;
        bad = 1'b1;
      end else begin
        case (kind)
          KIND_MSS: bad = (option_length != 8'd4);
          KIND_WS: bad = (option_length != 8'd3);
          KIND_SACK_OK: bad = (option_length != 8'd2);
          KIND_SACK:
          bad = (option_length != 8'd10) && (option_length != 8'd18) &&
              (option_length != 8'd26) && (option_length != 8'd34);
          KIND_TS: bad = (option_length != 8'd10);
          default: bad = 1'b0;
        endcase
        finished = bad || (next_cursor >= length);
      end
      walk_step = {
        next_cursor, found && (kind != KIND_EOL) && !bad, finished, bad, window[WINDOW_W-1:16], kind
      };
    end
  endfunction

  // TWO STEPS A CYCLE
  localparam integer OPTION_W = WINDOW_W - 8;
  localparam integer STEP_W = POS_W + 3 + OPTION_W;

  wire [  STEP_W-1:0] first_step = walk_step(cursor_reg, not_nop, area_reg, length_reg);
  wire [   POS_W-1:0] first_cursor = first_step[STEP_W-1-:POS_W];
  wire                first_took = first_step[OPTION_W+2];
  wire                first_finished = first_step[OPTION_W+1];
  wire                first_bad = first_step[OPTION_W];
  wire [OPTION_W-1:0] first_option = first_step[OPTION_W-1:0];

  wire [  STEP_W-1:0] second_step = walk_step(first_cursor, not_nop, area_reg, length_reg);
  wire [   POS_W-1:0] second_cursor = second_step[STEP_W-1-:POS_W];
  wire                second_took = second_step[OPTION_W+2] && !first_finished;
  wire                second_finished = second_step[OPTION_W+1];
  wire                second_bad = second_step[OPTION_W] && !first_finished;
  wire [OPTION_W-1:0] second_option = second_step[OPTION_W-1:0];

  wire                finish_now = first_finished || second_finished;
  wire                bad_now = first_bad || second_bad;

  assign s_ready = !busy_reg && !rst;

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (!busy_reg && s_valid) begin
        busy_reg <= 1'b1;
      end else if (busy_reg && finish_now) begin
        busy_reg <= 1'b0;
        done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!busy_reg && s_valid) begin
      area_reg   <= s_area;
      length_reg <= {3'b000, s_length};
      cursor_reg <= {POS_W{1'b0}};
    end else if (busy_reg) begin
      cursor_reg <= second_cursor;
    end
  end

  // OPTION VALUES
  // A later copy of an option replaces an earlier one.
  task automatic take_option(input [7:0] kind, input [63:0] value);
    begin
      case (kind)
        KIND_MSS: begin
          mss_valid_reg <= 1'b1;
          mss_reg       <= {value[7:0], value[15:8]};
        end
        KIND_WS: begin
          ws_valid_reg <= 1'b1;
          ws_reg       <= (value[7:0] > WS_MAX) ? WS_MAX[3:0] : value[3:0];
        end
        KIND_TS: begin
          ts_valid_reg <= 1'b1;
          tsval_reg    <= {value[7:0], value[15:8], value[23:16], value[31:24]};
          tsecr_reg    <= {value[39:32], value[47:40], value[55:48], value[63:56]};
        end
        default: begin
        end
      endcase
    end
  endtask

  // Values of options that a segment lacks read as zero, so no stale or unknown value
  // reaches the summary.
  always @(posedge clk) begin
    if (rst || (!busy_reg && s_valid)) begin
      malformed_reg <= 1'b0;
      mss_valid_reg <= 1'b0;
      ws_valid_reg  <= 1'b0;
      ts_valid_reg  <= 1'b0;
      mss_reg       <= 16'd0;
      ws_reg        <= 4'd0;
      tsval_reg     <= 32'd0;
      tsecr_reg     <= 32'd0;
    end else if (busy_reg) begin
      if (bad_now) begin
        malformed_reg <= 1'b1;
      end
      if (first_took) begin
        take_option(first_option[7:0], first_option[OPTION_W-1:8]);
      end
      if (second_took) begin
        take_option(second_option[7:0], second_option[OPTION_W-1:8]);
      end
    end
  end

  assign done      = done_reg;
  assign malformed = malformed_reg;
  assign mss_valid = mss_valid_reg;
  assign mss       = mss_reg;
  assign ws_valid  = ws_valid_reg;
  assign ws        = ws_reg;
  assign ts_valid  = ts_valid_reg;
  assign tsval     = tsval_reg;
  assign tsecr     = tsecr_reg;

endmodule
