// Template descriptor staging registers and the store's register read view.
module mst_tmpl_desc (
    input wire clk,
    input wire rst,

    // REQUEST
    input  wire [11:0] req_off,
    input  wire [31:0] req_wdata,
    input  wire        write,
    output wire        off_is_payload,
    output wire        off_is_known,
    output wire        off_aligned,

    // READ VIEW
    input  wire [ 8:0] select,
    input  wire        busy_refused,
    input  wire [ 3:0] commit_code,
    input  wire        sel_busy,
    input  wire        sel_valid,
    input  wire [15:0] psum,
    input  wire [ 7:0] fixsum,
    output reg  [31:0] reg_read,

    // DESCRIPTOR
    output wire [  8:0] len,
    output wire         body_en,
    output wire [  1:0] body_digits,
    output wire [  7:0] body_off,
    output wire         trl_en,
    output wire [  7:0] trl_off,
    output wire         slot_en,
    output wire [  7:0] slot_off,
    output wire [  3:0] fld_en,
    output wire [  7:0] fld_kind,
    output wire [ 31:0] fld_off,
    output wire [ 19:0] fld_width,
    output wire [ 15:0] fld_scale,
    output wire [255:0] fld_limit
);

  `include "mst_defs.vh"

  // REGISTER OFFSETS
  localparam [11:0] OFF_SELECT = 12'h000;
  localparam [11:0] OFF_CMD = 12'h004;
  localparam [11:0] OFF_STATUS = 12'h008;
  localparam [11:0] OFF_LEN = 12'h00c;
  localparam [11:0] OFF_BODYLEN = 12'h010;
  localparam [11:0] OFF_TRAILER = 12'h014;
  localparam [11:0] OFF_BALANCE = 12'h018;
  localparam [11:0] OFF_PSUM = 12'h01c;
  localparam [11:0] OFF_FIELD = 12'h020;  // four groups of 16 bytes
  localparam [11:0] OFF_PAYLOAD = 12'h100;  // 256 bytes

  // STAGING REGISTERS
  reg [8:0] len_reg;
  reg body_en_reg;
  reg [1:0] body_digits_reg;
  reg [7:0] body_off_reg;
  reg trl_en_reg;
  reg [7:0] trl_off_reg;
  reg slot_en_reg;
  reg [7:0] slot_off_reg;
  reg [3:0] fld_en_reg;
  reg [7:0] fld_kind_reg;
  reg [31:0] fld_off_reg;
  reg [19:0] fld_width_reg;
  reg [15:0] fld_scale_reg;
  reg [255:0] fld_limit_reg;

  // OFFSET DECODE
  wire off_is_field = (req_off >= OFF_FIELD) && (req_off < OFF_FIELD + 12'h40) &&
      (req_off[3:0] <= 4'h8);
  wire off_is_staging = (req_off == OFF_LEN) || (req_off == OFF_BODYLEN) ||
      (req_off == OFF_TRAILER) || (req_off == OFF_BALANCE) || off_is_field;

  assign off_is_payload = (req_off[11:8] == OFF_PAYLOAD[11:8]);
  assign off_is_known = off_is_payload || off_is_staging || (req_off == OFF_SELECT) ||
      (req_off == OFF_CMD) || (req_off == OFF_STATUS) || (req_off == OFF_PSUM);
  assign off_aligned = (req_off[1:0] == 2'b00);

  // REGISTER READ MUX
  integer group;
  always @(*) begin
    reg_read = 32'd0;
    case (req_off)
      OFF_SELECT: reg_read = {23'd0, select};
      OFF_STATUS: reg_read = {23'd0, busy_refused, commit_code, 2'b00, sel_busy, sel_valid};
      OFF_LEN: reg_read = {23'd0, len_reg};
      OFF_BODYLEN: reg_read = {body_en_reg, 21'd0, body_digits_reg, body_off_reg};
      OFF_TRAILER: reg_read = {trl_en_reg, 23'd0, trl_off_reg};
      OFF_BALANCE: reg_read = {slot_en_reg, 23'd0, slot_off_reg};
      OFF_PSUM: reg_read = {8'd0, fixsum, psum};
      default: begin
        for (group = 0; group < MST_FIELDS; group = group + 1) begin
          if (req_off == OFF_FIELD + group[11:0] * 12'h10) begin
            reg_read = {
              fld_en_reg[group],
              7'd0,
              fld_scale_reg[group*4+:4],
              2'd0,
              fld_kind_reg[group*2+:2],
              3'd0,
              fld_width_reg[group*5+:5],
              fld_off_reg[group*8+:8]
            };
          end
          if (req_off == OFF_FIELD + group[11:0] * 12'h10 + 12'h4) begin
            reg_read = fld_limit_reg[group*64+:32];
          end
          if (req_off == OFF_FIELD + group[11:0] * 12'h10 + 12'h8) begin
            reg_read = fld_limit_reg[group*64+32+:32];
          end
        end
      end
    endcase
  end

  // STAGING WRITES
  integer write_group;
  always @(posedge clk) begin
    if (rst) begin
      len_reg         <= 9'd0;
      body_en_reg     <= 1'b0;
      body_digits_reg <= 2'd0;
      body_off_reg    <= 8'd0;
      trl_en_reg      <= 1'b0;
      trl_off_reg     <= 8'd0;
      slot_en_reg     <= 1'b0;
      slot_off_reg    <= 8'd0;
      fld_en_reg      <= 4'd0;
      fld_kind_reg    <= 8'd0;
      fld_off_reg     <= 32'd0;
      fld_width_reg   <= 20'd0;
      fld_scale_reg   <= 16'd0;
      fld_limit_reg   <= 256'd0;
    end else if (write) begin
      case (req_off)
        OFF_LEN: len_reg <= req_wdata[8:0];
        OFF_BODYLEN: begin
          body_en_reg     <= req_wdata[31];
          body_digits_reg <= req_wdata[9:8];
          body_off_reg    <= req_wdata[7:0];
        end
        OFF_TRAILER: begin
          trl_en_reg  <= req_wdata[31];
          trl_off_reg <= req_wdata[7:0];
        end
        OFF_BALANCE: begin
          slot_en_reg  <= req_wdata[31];
          slot_off_reg <= req_wdata[7:0];
        end
        default: begin
          for (write_group = 0; write_group < MST_FIELDS; write_group = write_group + 1) begin
            if (req_off == OFF_FIELD + write_group[11:0] * 12'h10) begin
              fld_en_reg[write_group]         <= req_wdata[31];
              fld_scale_reg[write_group*4+:4] <= req_wdata[23:20];
              fld_kind_reg[write_group*2+:2]  <= req_wdata[17:16];
              fld_width_reg[write_group*5+:5] <= req_wdata[12:8];
              fld_off_reg[write_group*8+:8]   <= req_wdata[7:0];
            end
            if (req_off == OFF_FIELD + write_group[11:0] * 12'h10 + 12'h4) begin
              fld_limit_reg[write_group*64+:32] <= req_wdata;
            end
            if (req_off == OFF_FIELD + write_group[11:0] * 12'h10 + 12'h8) begin
              fld_limit_reg[write_group*64+32+:32] <= req_wdata;
            end
          end
        end
      endcase
    end
  end

  assign len         = len_reg;
  assign body_en     = body_en_reg;
  assign body_digits = body_digits_reg;
  assign body_off    = body_off_reg;
  assign trl_en      = trl_en_reg;
  assign trl_off     = trl_off_reg;
  assign slot_en     = slot_en_reg;
  assign slot_off    = slot_off_reg;
  assign fld_en      = fld_en_reg;
  assign fld_kind    = fld_kind_reg;
  assign fld_off     = fld_off_reg;
  assign fld_width   = fld_width_reg;
  assign fld_scale   = fld_scale_reg;
  assign fld_limit   = fld_limit_reg;

endmodule
