// Order templates: payload SRAM, metadata RAM, host window and commit-time sums.
module mst_tmpl_store (
    input wire clk,
    input wire rst,

    // REGISTER BUS
    input  wire        reg_req,
    input  wire        reg_we,
    /* verilator lint_off UNUSEDSIGNAL */  // region bits are decoded by the register file
    input  wire [19:0] reg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] reg_wdata,
    input  wire [ 3:0] reg_wstrb,
    input  wire        reg_sel_template,
    output wire        template_reg_ack,
    output wire [31:0] template_reg_rdata,
    output wire        template_reg_err,

    // BUILDER ROW PORT
    input  wire         bld_tpl_rd_req,   // read unless the patcher aborts in this cycle
    input  wire         bld_tpl_rd_en,
    input  wire [ 11:0] bld_tpl_rd_addr,
    output wire [255:0] tpl_rd_data,

    // METADATA PORT
    input  wire         ord_meta_rd_en,
    input  wire [  8:0] ord_meta_rd_addr,
    output wire         tpl_meta_valid,
    output wire [  8:0] tpl_meta_len,
    output wire [ 15:0] tpl_meta_psum,
    output wire [ 15:0] tpl_meta_lsum,
    output wire [  7:0] tpl_meta_fixsum,
    output wire [  3:0] tpl_meta_fld_en,
    output wire [  7:0] tpl_meta_fld_kind,
    output wire [ 31:0] tpl_meta_fld_off,
    output wire [ 19:0] tpl_meta_fld_width,
    output wire [ 15:0] tpl_meta_fld_scale,
    output wire [255:0] tpl_meta_fld_limit,
    output wire         tpl_meta_slot_en,
    output wire [  7:0] tpl_meta_slot_off,
    output wire [ 15:0] tpl_meta_slot_value,
    output wire         tpl_meta_trl_en,
    output wire [  7:0] tpl_meta_trl_off,

    // TEMPLATES IN USE
    input wire [ 3:0] ord_tmpl_busy,
    input wire [35:0] ord_tmpl_index
);

  `include "mst_defs.vh"

  localparam integer TPL_COUNT = MST_SESSIONS * MST_TMPLS;
  localparam integer IDX_W = MST_SESSION_W + MST_TMPL_W;
  localparam integer ROWS = TPL_COUNT * 8;

  // REGISTER OFFSETS
  localparam [11:0] OFF_SELECT = 12'h000;
  localparam [11:0] OFF_CMD = 12'h004;

  localparam [31:0] CMD_COMMIT = 32'd1;
  localparam [31:0] CMD_INVALIDATE = 32'd2;

  // COMMIT STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DECODE = 4'd1;
  localparam [3:0] ST_ROW_READ = 4'd2;
  localparam [3:0] ST_ROW_WAIT = 4'd3;
  localparam [3:0] ST_ROW_WRITE = 4'd4;
  localparam [3:0] ST_CHECK = 4'd5;
  localparam [3:0] ST_SUM_READ = 4'd6;
  localparam [3:0] ST_SUM_WAIT = 4'd7;
  localparam [3:0] ST_SUM_ADD = 4'd8;
  localparam [3:0] ST_META = 4'd9;
  localparam [3:0] ST_FINISH = 4'd10;
  localparam [3:0] ST_ACK = 4'd11;

  // Row patch purposes
  localparam [1:0] PATCH_HOST = 2'd0;
  localparam [1:0] PATCH_BODY_FIRST = 2'd1;
  localparam [1:0] PATCH_BODY_SECOND = 2'd2;

  wire [IDX_W-1:0] sel_index;

  // HOST REQUEST
  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg req_we_reg;
  reg [11:0] req_off_reg;
  reg [31:0] req_wdata_reg;
  reg [3:0] req_wstrb_reg;
  reg ack_reg;
  reg ack_next;
  reg err_reg;
  reg err_next;
  reg [31:0] rdata_reg;
  reg [31:0] rdata_next;

  // STATUS
  reg [IDX_W-1:0] select_reg;
  reg [3:0] commit_code_reg;
  reg busy_refused_reg;
  reg [TPL_COUNT-1:0] valid_reg;
  reg [TPL_COUNT-1:0] valid_next;
  wire sel_valid = valid_reg[select_reg];
  wire sel_valid_next;

  // COMMIT SEQUENCE
  reg [1:0] patch_kind_reg;
  reg [2:0] row_reg;

  wire port_free = !bld_tpl_rd_req;

  // BUSY CHECK
  reg sel_busy;
  integer slot;
  always @(*) begin
    sel_busy = 1'b0;
    for (slot = 0; slot < MST_SLOTS; slot = slot + 1) begin
      if (ord_tmpl_busy[slot] && ord_tmpl_index[slot*IDX_W+:IDX_W] == select_reg) begin
        sel_busy = 1'b1;
      end
    end
  end

  assign sel_index = select_reg;

  // DESCRIPTOR STAGING
  wire         off_is_payload;
  wire         off_is_known;
  wire         off_aligned;
  wire [ 31:0] reg_read;
  wire [  8:0] len;
  wire         body_en;
  wire [  1:0] body_digits;
  wire [  7:0] body_off;
  wire         trl_en;
  wire [  7:0] trl_off;
  wire         slot_en;
  wire [  7:0] slot_off;
  wire [  3:0] fld_en;
  wire [  7:0] fld_kind;
  wire [ 31:0] fld_off;
  wire [ 19:0] fld_width;
  wire [ 15:0] fld_scale;
  wire [255:0] fld_limit;
  wire [ 15:0] psum;
  wire [ 15:0] lsum;
  wire [  7:0] fixsum;
  wire [ 15:0] slot_value;

  wire         desc_write = state_reg == ST_DECODE && req_we_reg && off_aligned &&
      (req_off_reg == OFF_SELECT || !sel_busy);

  mst_tmpl_desc u_desc (
      .clk           (clk),
      .rst           (rst),
      .req_off       (req_off_reg),
      .req_wdata     (req_wdata_reg),
      .write         (desc_write),
      .off_is_payload(off_is_payload),
      .off_is_known  (off_is_known),
      .off_aligned   (off_aligned),
      .select        (select_reg),
      .busy_refused  (busy_refused_reg),
      .commit_code   (commit_code_reg),
      .sel_busy      (sel_busy),
      .sel_valid     (sel_valid),
      .psum          (psum),
      .fixsum        (fixsum),
      .reg_read      (reg_read),
      .len           (len),
      .body_en       (body_en),
      .body_digits   (body_digits),
      .body_off      (body_off),
      .trl_en        (trl_en),
      .trl_off       (trl_off),
      .slot_en       (slot_en),
      .slot_off      (slot_off),
      .fld_en        (fld_en),
      .fld_kind      (fld_kind),
      .fld_off       (fld_off),
      .fld_width     (fld_width),
      .fld_scale     (fld_scale),
      .fld_limit     (fld_limit)
  );

  // COMMIT RULES
  wire [3:0] rule_code;

  mst_tmpl_rules u_rules (
      .len        (len),
      .body_en    (body_en),
      .body_digits(body_digits),
      .body_off   (body_off),
      .trl_en     (trl_en),
      .trl_off    (trl_off),
      .slot_en    (slot_en),
      .slot_off   (slot_off),
      .fld_en     (fld_en),
      .fld_kind   (fld_kind),
      .fld_off    (fld_off),
      .fld_width  (fld_width),
      .fld_scale  (fld_scale),
      .fld_limit  (fld_limit),
      .code       (rule_code)
  );

  // ROW MERGE AND SUMS
  wire [255:0] merged_row;
  wire [255:0] ram_rdata;

  mst_tmpl_rows u_rows (
      .clk        (clk),
      .row_load   (state_reg == ST_ROW_WAIT || state_reg == ST_SUM_WAIT),
      .sum_clear  (state_reg == ST_CHECK),
      .text_load  (state_reg == ST_ROW_READ && patch_kind_reg != PATCH_HOST),
      .sum_add    (state_reg == ST_SUM_ADD),
      .row        (row_reg),
      .ram_rdata  (ram_rdata),
      .host_patch (patch_kind_reg == PATCH_HOST),
      .req_off    (req_off_reg[4:2]),
      .req_wdata  (req_wdata_reg),
      .req_wstrb  (req_wstrb_reg),
      .merged_row (merged_row),
      .len        (len),
      .body_digits(body_digits),
      .body_off   (body_off),
      .trl_en     (trl_en),
      .trl_off    (trl_off),
      .slot_off   (slot_off),
      .fld_en     (fld_en),
      .fld_off    (fld_off),
      .fld_width  (fld_width),
      .psum       (psum),
      .lsum       (lsum),
      .fixsum     (fixsum),
      .slot_value (slot_value)
  );

  wire [2:0] last_row = len[8] ? 3'd7 : len[7:5] - {2'b00, len[4:0] == 5'd0};
  wire [2:0] body_first_row = body_off[7:5];
  wire body_crosses = ({1'b0, body_off[4:0]} + {4'd0, body_digits}) > 6'd32;
  wire [2:0] body_last_row = body_first_row + {2'b00, body_crosses};

  // PAYLOAD SRAM PORT
  // The macros and the commit sequence follow the builder's request and not its read, because
  // the read waits for the patcher's abort and would reach the macro pins too late. A request
  // that the abort withdraws reads a row that the row register does not take, and the commit
  // waits for that cycle as for any builder read.
  reg ram_en;
  reg ram_we;
  reg [11:0] ram_addr;

  always @(*) begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = {sel_index, row_reg};
    if (bld_tpl_rd_req) begin
      ram_en   = 1'b1;
      ram_addr = bld_tpl_rd_addr;
    end else if (state_reg == ST_ROW_READ || state_reg == ST_SUM_READ) begin
      ram_en = 1'b1;
    end else if (state_reg == ST_ROW_WRITE) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end
  end

  mst_ram_sp #(
      .WIDTH(MST_ROW_W),
      .DEPTH(ROWS)
  ) u_payload (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(merged_row),
      .rdata(ram_rdata)
  );

  // BUILDER ROW REGISTER
  // Builder rows leave through a register loaded on the edge after each builder read and held
  // until the next one, so that the port is driven by a flop and not by the read multiplexer.
  reg                 bld_read_reg;
  reg [MST_ROW_W-1:0] bld_row_reg;

  always @(posedge clk) begin
    if (rst) bld_read_reg <= 1'b0;
    else bld_read_reg <= bld_tpl_rd_en;
  end

  always @(posedge clk) begin
    if (bld_read_reg) bld_row_reg <= ram_rdata;
  end

  assign tpl_rd_data = bld_row_reg;

  // METADATA
  // The commit writes the copy that reads do not use in ST_META and turns reads over to it on
  // that edge, then writes the other copy in ST_FINISH.
  mst_tmpl_meta u_meta (
      .clk                (clk),
      .rst                (rst),
      .write              (state_reg == ST_META || state_reg == ST_FINISH),
      .swap               (state_reg == ST_META),
      .write_addr         (sel_index),
      .len                (len),
      .psum               (psum),
      .lsum               (lsum),
      .fixsum             (fixsum),
      .fld_en             (fld_en),
      .fld_kind           (fld_kind),
      .fld_off            (fld_off),
      .fld_width          (fld_width),
      .fld_scale          (fld_scale),
      .fld_limit          (fld_limit),
      .slot_en            (slot_en),
      .slot_off           (slot_off),
      .slot_value         (slot_value),
      .trl_en             (trl_en),
      .trl_off            (trl_off),
      .valid              (valid_reg),
      .write_valid_next   (sel_valid_next),
      .ord_meta_rd_en     (ord_meta_rd_en),
      .ord_meta_rd_addr   (ord_meta_rd_addr),
      .tpl_meta_valid     (tpl_meta_valid),
      .tpl_meta_len       (tpl_meta_len),
      .tpl_meta_psum      (tpl_meta_psum),
      .tpl_meta_lsum      (tpl_meta_lsum),
      .tpl_meta_fixsum    (tpl_meta_fixsum),
      .tpl_meta_fld_en    (tpl_meta_fld_en),
      .tpl_meta_fld_kind  (tpl_meta_fld_kind),
      .tpl_meta_fld_off   (tpl_meta_fld_off),
      .tpl_meta_fld_width (tpl_meta_fld_width),
      .tpl_meta_fld_scale (tpl_meta_fld_scale),
      .tpl_meta_fld_limit (tpl_meta_fld_limit),
      .tpl_meta_slot_en   (tpl_meta_slot_en),
      .tpl_meta_slot_off  (tpl_meta_slot_off),
      .tpl_meta_slot_value(tpl_meta_slot_value),
      .tpl_meta_trl_en    (tpl_meta_trl_en),
      .tpl_meta_trl_off   (tpl_meta_trl_off)
  );

  // CONTROL
  always @(*) begin
    state_next = state_reg;
    ack_next   = 1'b0;
    err_next   = 1'b0;
    rdata_next = rdata_reg;
    case (state_reg)
      ST_IDLE: begin
        if (reg_req && reg_sel_template) state_next = ST_DECODE;
      end
      ST_DECODE: begin
        state_next = ST_IDLE;
        ack_next   = 1'b1;
        rdata_next = 32'd0;
        if (!off_is_known || !off_aligned) begin
          err_next = 1'b1;
        end else if (!req_we_reg) begin
          if (off_is_payload) begin
            ack_next   = 1'b0;
            state_next = ST_ROW_READ;
          end else begin
            rdata_next = reg_read;
          end
        end else if (off_is_payload) begin
          if (sel_busy) begin
            err_next = 1'b1;
          end else begin
            ack_next   = 1'b0;
            state_next = ST_ROW_READ;
          end
        end else if (req_off_reg == OFF_CMD) begin
          if (req_wdata_reg != CMD_COMMIT && req_wdata_reg != CMD_INVALIDATE) begin
            err_next = 1'b1;
          end else if (sel_busy) begin
            err_next = 1'b1;
          end else if (req_wdata_reg == CMD_COMMIT) begin
            ack_next   = 1'b0;
            state_next = ST_CHECK;
          end
        end else if (req_off_reg != OFF_SELECT && sel_busy) begin
          err_next = 1'b1;
        end
      end
      ST_ROW_READ: begin
        if (port_free) state_next = ST_ROW_WAIT;
      end
      ST_ROW_WAIT: begin
        if (!req_we_reg && patch_kind_reg == PATCH_HOST) begin
          state_next = ST_ACK;
          rdata_next = ram_rdata[req_off_reg[4:2]*32+:32];
        end else begin
          state_next = ST_ROW_WRITE;
        end
      end
      ST_ROW_WRITE: begin
        if (port_free) begin
          if (patch_kind_reg == PATCH_BODY_FIRST && body_last_row != body_first_row) begin
            state_next = ST_ROW_READ;
          end else if (patch_kind_reg == PATCH_HOST) begin
            state_next = ST_ACK;
          end else begin
            state_next = ST_SUM_READ;
          end
        end
      end
      ST_CHECK: begin
        if (rule_code != 4'd0) begin
          state_next = ST_IDLE;
          ack_next   = 1'b1;
          err_next   = 1'b1;
        end else if (body_en) begin
          state_next = ST_ROW_READ;
        end else begin
          state_next = ST_SUM_READ;
        end
      end
      ST_SUM_READ: begin
        if (port_free) state_next = ST_SUM_WAIT;
      end
      ST_SUM_WAIT: begin
        state_next = ST_SUM_ADD;
      end
      ST_SUM_ADD: begin
        state_next = (row_reg == last_row) ? ST_META : ST_SUM_READ;
      end
      ST_META: begin
        state_next = ST_FINISH;
      end
      ST_FINISH: begin
        state_next = ST_IDLE;
        ack_next   = 1'b1;
      end
      ST_ACK: begin
        state_next = ST_IDLE;
        ack_next   = 1'b1;
      end
      default: state_next = ST_IDLE;
    endcase
  end

  // DATAPATH REGISTERS
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && reg_req && reg_sel_template) begin
      req_we_reg     <= reg_we;
      req_off_reg    <= reg_addr[11:0];
      req_wdata_reg  <= reg_wdata;
      req_wstrb_reg  <= reg_wstrb;
      patch_kind_reg <= PATCH_HOST;
    end

    if (state_reg == ST_DECODE) begin
      row_reg <= req_off_reg[7:5];
    end

    if (state_reg == ST_ROW_WRITE && port_free && patch_kind_reg == PATCH_BODY_FIRST) begin
      patch_kind_reg <= PATCH_BODY_SECOND;
      row_reg        <= body_last_row;
    end

    if (state_reg == ST_ROW_WRITE && port_free && patch_kind_reg != PATCH_HOST &&
        !(patch_kind_reg == PATCH_BODY_FIRST && body_last_row != body_first_row)) begin
      row_reg <= 3'd0;
    end

    if (state_reg == ST_CHECK) begin
      patch_kind_reg <= PATCH_BODY_FIRST;
      row_reg        <= body_en ? body_first_row : 3'd0;
    end

    if (state_reg == ST_SUM_ADD) begin
      row_reg <= row_reg + 3'd1;
    end

    rdata_reg <= rdata_next;
  end

  // VALID BITS
  // Invalidate on the edge that passes the busy check, so that an ARM on that edge is refused.
  wire invalidate = state_reg == ST_DECODE && req_we_reg && off_aligned && !sel_busy &&
      (off_is_payload || (req_off_reg == OFF_CMD &&
      (req_wdata_reg == CMD_COMMIT || req_wdata_reg == CMD_INVALIDATE)));

  assign sel_valid_next = !invalidate && (state_reg == ST_FINISH || sel_valid);

  always @(*) begin
    valid_next             = valid_reg;
    valid_next[select_reg] = sel_valid_next;
  end

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= ST_IDLE;
      ack_reg          <= 1'b0;
      err_reg          <= 1'b0;
      valid_reg        <= {TPL_COUNT{1'b0}};
      select_reg       <= {IDX_W{1'b0}};
      commit_code_reg  <= 4'd0;
      busy_refused_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      ack_reg   <= ack_next;
      err_reg   <= err_next;
      valid_reg <= valid_next;

      if (state_reg == ST_DECODE && req_we_reg && sel_busy && off_is_known && off_aligned &&
          req_off_reg != OFF_SELECT) begin
        busy_refused_reg <= 1'b1;
      end

      if (state_reg == ST_CHECK) begin
        commit_code_reg <= rule_code;
      end

      if (desc_write && req_off_reg == OFF_SELECT) begin
        select_reg       <= req_wdata_reg[IDX_W-1:0];
        busy_refused_reg <= 1'b0;
      end
    end
  end

  assign template_reg_ack   = ack_reg;
  assign template_reg_err   = err_reg;
  assign template_reg_rdata = rdata_reg;

endmodule
