// Unit test of the template store: host window, commit rules, sums and the builder port.
`timescale 1ns / 1ps

module tb_mst_tmpl_store;

  localparam integer WATCHDOG_CYCLES = 400_000;
  localparam integer ACK_TIMEOUT = 200;
  localparam integer RANDOM_TEMPLATES = 24;

  // Register offsets inside the region
  localparam int OFF_SELECT = 'h000;
  localparam int OFF_CMD = 'h004;
  localparam int OFF_STATUS = 'h008;
  localparam int OFF_LEN = 'h00c;
  localparam int OFF_BODYLEN = 'h010;
  localparam int OFF_TRAILER = 'h014;
  localparam int OFF_BALANCE = 'h018;
  localparam int OFF_PSUM = 'h01c;
  localparam int OFF_FIELD = 'h020;
  localparam int OFF_PAYLOAD = 'h100;
  localparam int REGION = 'h40000;

  localparam int ERR_NONE = 0;
  localparam int ERR_LEN = 1;
  localparam int ERR_KIND = 2;
  localparam int ERR_BOUNDS = 3;
  localparam int ERR_OVERLAP = 4;
  localparam int ERR_LIMIT = 5;
  localparam int ERR_BALANCE = 6;
  localparam int ERR_FIX_BALANCE = 7;
  localparam int ERR_FIX = 8;

  logic         clk = 1'b0;
  logic         rst;
  logic         reg_req;
  logic         reg_we;
  logic [ 19:0] reg_addr;
  logic [ 31:0] reg_wdata;
  logic [  3:0] reg_wstrb;
  logic         reg_sel_template;
  wire          template_reg_ack;
  wire  [ 31:0] template_reg_rdata;
  wire          template_reg_err;
  logic         bld_tpl_rd_req;
  logic         bld_tpl_rd_en;
  logic [ 11:0] bld_tpl_rd_addr;
  wire  [255:0] tpl_rd_data;
  logic         ord_meta_rd_en;
  logic [  8:0] ord_meta_rd_addr;
  wire          tpl_meta_valid;
  wire  [  8:0] tpl_meta_len;
  wire  [ 15:0] tpl_meta_psum;
  wire  [ 15:0] tpl_meta_lsum;
  wire  [  7:0] tpl_meta_fixsum;
  wire  [  3:0] tpl_meta_fld_en;
  wire  [  7:0] tpl_meta_fld_kind;
  wire  [ 31:0] tpl_meta_fld_off;
  wire  [ 19:0] tpl_meta_fld_width;
  wire  [ 15:0] tpl_meta_fld_scale;
  wire  [255:0] tpl_meta_fld_limit;
  wire          tpl_meta_slot_en;
  wire  [  7:0] tpl_meta_slot_off;
  wire  [ 15:0] tpl_meta_slot_value;
  wire          tpl_meta_trl_en;
  wire  [  7:0] tpl_meta_trl_off;
  logic [  3:0] ord_tmpl_busy;
  logic [ 35:0] ord_tmpl_index;

  always #1.28 clk = ~clk;

  mst_tmpl_store u_dut (
      .clk                (clk),
      .rst                (rst),
      .reg_req            (reg_req),
      .reg_we             (reg_we),
      .reg_addr           (reg_addr),
      .reg_wdata          (reg_wdata),
      .reg_wstrb          (reg_wstrb),
      .reg_sel_template   (reg_sel_template),
      .template_reg_ack   (template_reg_ack),
      .template_reg_rdata (template_reg_rdata),
      .template_reg_err   (template_reg_err),
      .bld_tpl_rd_req     (bld_tpl_rd_req),
      .bld_tpl_rd_en      (bld_tpl_rd_en),
      .bld_tpl_rd_addr    (bld_tpl_rd_addr),
      .tpl_rd_data        (tpl_rd_data),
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
      .tpl_meta_trl_off   (tpl_meta_trl_off),
      .ord_tmpl_busy      (ord_tmpl_busy),
      .ord_tmpl_index     (ord_tmpl_index)
  );

  integer checks = 0;
  integer errors = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  task automatic check(input string what, input longint got, input longint expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $error("%s: got %0h expected %0h", what, got, expected);
    end
  endtask

  // REFERENCE TEMPLATE
  typedef struct {
    int len;
    byte unsigned payload[256];
    bit fld_en[4];
    int fld_kind[4];
    int fld_off[4];
    int fld_width[4];
    int fld_scale[4];
    longint unsigned fld_limit[4];
    bit slot_en;
    int slot_off;
    bit trl_en;
    int trl_off;
    bit body_en;
    int body_off;
    int body_digits;
  } tmpl_t;

  byte unsigned ram_model[512][256];

  function automatic bit [15:0] fold(input longint unsigned total);
    longint unsigned value = total;
    while (value > 64'hffff) value = (value & 64'hffff) + (value >> 16);
    return value[15:0];
  endfunction

  // Byte-serial RFC 1071 sum over the bytes selected by the mask.
  function automatic bit [15:0] serial_sum(input tmpl_t t, input bit mask[256]);
    longint unsigned total = 0;
    for (int i = 0; i < t.len; i++) begin
      if (mask[i]) total += (i % 2 == 0) ? (longint'(t.payload[i]) << 8) : longint'(t.payload[i]);
    end
    return fold(total);
  endfunction

  function automatic bit is_late(input tmpl_t t, input int pos);
    for (int f = 0; f < 4; f++) begin
      if (t.fld_en[f] && pos >= t.fld_off[f] && pos < t.fld_off[f] + t.fld_width[f]) return 1;
    end
    if (t.trl_en && pos >= t.trl_off && pos < t.trl_off + 3) return 1;
    return 0;
  endfunction

  // REGISTER BUS
  task automatic reg_access(input bit we, input int offset, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waited = 0;
    @(negedge clk);
    reg_req = 1'b1;
    reg_we = we;
    reg_addr = 20'(REGION + offset);
    reg_wdata = wdata;
    reg_wstrb = strb;
    reg_sel_template = 1'b1;
    @(negedge clk);
    reg_req = 1'b0;
    reg_sel_template = 1'b0;
    while (!template_reg_ack) begin
      @(negedge clk);
      waited++;
      if (waited > ACK_TIMEOUT) $fatal(1, "no ack for offset %0h", offset);
    end
    rdata = template_reg_rdata;
    err   = template_reg_err;
    @(negedge clk);
    checks++;
    if (template_reg_ack) begin
      errors++;
      $error("second ack for one request");
    end
  endtask

  task automatic reg_write(input int offset, input logic [31:0] wdata, input bit expect_err);
    logic [31:0] rdata;
    bit err;
    reg_access(1'b1, offset, wdata, 4'hf, rdata, err);
    check($sformatf("write %0h error", offset), err, expect_err);
  endtask

  task automatic reg_read(input int offset, output logic [31:0] rdata);
    bit err;
    reg_access(1'b0, offset, 32'd0, 4'h0, rdata, err);
    check($sformatf("read %0h error", offset), err, 0);
  endtask

  // TEMPLATE LOAD
  task automatic load_descriptors(input tmpl_t t);
    reg_write(OFF_LEN, t.len, 0);
    reg_write(OFF_BODYLEN, {t.body_en, 21'd0, 2'(t.body_digits), 8'(t.body_off)}, 0);
    reg_write(OFF_TRAILER, {t.trl_en, 23'd0, 8'(t.trl_off)}, 0);
    reg_write(OFF_BALANCE, {t.slot_en, 23'd0, 8'(t.slot_off)}, 0);
    for (int f = 0; f < 4; f++) begin
      reg_write(OFF_FIELD + 16 * f, {
                t.fld_en[f],
                7'd0,
                4'(t.fld_scale[f]),
                2'd0,
                2'(t.fld_kind[f]),
                3'd0,
                5'(t.fld_width[f]),
                8'(t.fld_off[f])
                }, 0);
      reg_write(OFF_FIELD + 16 * f + 4, t.fld_limit[f][31:0], 0);
      reg_write(OFF_FIELD + 16 * f + 8, t.fld_limit[f][63:32], 0);
    end
  endtask

  task automatic load_payload(input int index, input tmpl_t t);
    for (int w = 0; w < 64; w++) begin
      reg_write(OFF_PAYLOAD + 4 * w, {
                t.payload[4*w+3], t.payload[4*w+2], t.payload[4*w+1], t.payload[4*w]}, 0);
      for (int k = 0; k < 4; k++) ram_model[index][4*w+k] = t.payload[4*w+k];
    end
  endtask

  // Writes the BodyLength text into the reference the way the store must.
  function automatic void apply_body_length(inout tmpl_t t);
    int value;
    if (!t.body_en) return;
    value = (t.trl_off - 3) - (t.body_off + t.body_digits + 1);
    for (int d = t.body_digits - 1; d >= 0; d--) begin
      t.payload[t.body_off+d] = 8'h30 + value % 10;
      value = value / 10;
    end
  endfunction

  task automatic read_meta(input int index);
    @(negedge clk);
    ord_meta_rd_en   = 1'b1;
    ord_meta_rd_addr = 9'(index);
    @(negedge clk);
    ord_meta_rd_en = 1'b0;
  endtask

  task automatic check_meta(input int index, input tmpl_t t);
    bit all_mask[256];
    bit late_mask[256];
    int fix_total = 0;
    for (int i = 0; i < 256; i++) begin
      all_mask[i]  = 1;
      late_mask[i] = is_late(t, i);
      if (t.trl_en && i < t.trl_off - 3 && !is_late(t, i) && i < t.len) fix_total += t.payload[i];
    end
    read_meta(index);
    check("meta valid", tpl_meta_valid, 1);
    check("meta len", tpl_meta_len, t.len);
    check("meta psum", tpl_meta_psum, serial_sum(t, all_mask));
    check("meta lsum", tpl_meta_lsum, serial_sum(t, late_mask));
    if (t.trl_en) check("meta fixsum", tpl_meta_fixsum, fix_total % 256);
    if (t.slot_en) begin
      check("meta slot value", tpl_meta_slot_value, {t.payload[t.slot_off], t.payload[t.slot_off+1]
            });
    end
    for (int f = 0; f < 4; f++) begin
      check("meta field enable", tpl_meta_fld_en[f], t.fld_en[f]);
      if (t.fld_en[f]) begin
        check("meta field offset", tpl_meta_fld_off[f*8+:8], t.fld_off[f]);
        check("meta field limit", tpl_meta_fld_limit[f*64+:64], t.fld_limit[f]);
      end
    end
  endtask

  task automatic check_row(input string what, input int r, input tmpl_t t);
    for (int k = 0; k < 32; k++) begin
      check($sformatf("%s row %0d byte %0d", what, r, k), tpl_rd_data[k*8+:8], t.payload[r*32+k]);
    end
  endtask

  // BUILDER ROW PORT
  // A row read on edge k is on tpl_rd_data from edge k+1 on and stays there until the next
  // read replaces it, also while the host reads the macros.
  task automatic check_rows(input int index, input tmpl_t t);
    logic [255:0] held;
    logic [ 31:0] rdata;
    for (int r = 0; r < 8; r++) begin
      @(negedge clk);
      held            = tpl_rd_data;
      bld_tpl_rd_req  = 1'b1;
      bld_tpl_rd_en   = 1'b1;
      bld_tpl_rd_addr = 12'(index * 8 + r);
      @(negedge clk);
      bld_tpl_rd_req = 1'b0;
      bld_tpl_rd_en  = 1'b0;
      check("row held until the edge after the read", tpl_rd_data === held, 1);
      @(negedge clk);
      check_row("spaced", r, t);
      reg_read(OFF_PAYLOAD + 32 * ((r + 3) % 8), rdata);
      check_row("after a host read", r, t);
    end

    // a read on every edge
    for (int n = 0; n < 10; n++) begin
      @(negedge clk);
      if (n >= 2) check_row("streamed", n - 2, t);
      bld_tpl_rd_req  = n < 8;
      bld_tpl_rd_en   = n < 8;
      bld_tpl_rd_addr = 12'(index * 8 + n % 8);
    end
    bld_tpl_rd_req = 1'b0;
    bld_tpl_rd_en  = 1'b0;
  endtask

  function automatic tmpl_t plain_template(input int len);
    tmpl_t t;
    t.len = len;
    for (int i = 0; i < 256; i++) t.payload[i] = (i < len) ? $urandom_range(255) : 0;
    for (int f = 0; f < 4; f++) begin
      t.fld_en[f] = 0;
      t.fld_kind[f] = 0;
      t.fld_off[f] = 0;
      t.fld_width[f] = 1;
      t.fld_scale[f] = 0;
      t.fld_limit[f] = 0;
    end
    t.slot_en = 0;
    t.slot_off = 0;
    t.trl_en = 0;
    t.trl_off = 0;
    t.body_en = 0;
    t.body_off = 0;
    t.body_digits = 0;
    return t;
  endfunction

  // Random legal template: fields in order, then a slot or a FIX trailer.
  function automatic tmpl_t random_template();
    tmpl_t t;
    int pos;
    t   = plain_template($urandom_range(200, 256));
    pos = $urandom_range(0, 9);
    if ($urandom_range(1)) begin
      t.body_en = 1;
      t.body_digits = 3;
      t.body_off = pos;
      pos += 4;
    end
    for (int f = 0; f < 4; f++) begin
      t.fld_en[f] = $urandom_range(3) != 0;
      if (!t.fld_en[f]) continue;
      t.fld_kind[f] = $urandom_range(2);
      if (t.fld_kind[f] == 2) begin
        t.fld_width[f] = $urandom_range(6, 20);
        t.fld_scale[f] = $urandom_range(0, 2);
        t.fld_limit[f] = 999;
      end else begin
        t.fld_width[f] = 1 << $urandom_range(3);
        t.fld_limit[f] = 100;
      end
      t.fld_off[f] = pos;
      pos += t.fld_width[f] + $urandom_range(0, 5);
    end
    if (t.body_en || $urandom_range(1)) begin
      t.trl_en  = 1;
      t.trl_off = pos + 3 + $urandom_range(0, 10);
    end else begin
      t.slot_en  = 1;
      t.slot_off = pos + 16 + $urandom_range(0, 10);
    end
    return t;
  endfunction

  task automatic commit_expect(input int code);
    logic [31:0] status;
    reg_write(OFF_CMD, 1, code != ERR_NONE);
    reg_read(OFF_STATUS, status);
    check("commit code", status[7:4], code);
    check("valid after commit", status[0], code == ERR_NONE);
  endtask

  // ARM READS ON EVERY EDGE
  // The order side reads metadata on every edge while commits run. A read that finds its
  // template valid must return the metadata of its last commit.
  bit    arm_storm = 1'b0;
  int    storm_index[3];
  tmpl_t storm_tmpl[3];
  int    storm_reads = 0;

  always @(negedge clk) begin
    if (arm_storm) begin
      automatic int pick = $urandom_range(2);
      ord_meta_rd_en   = 1'b1;
      ord_meta_rd_addr = 9'(storm_index[pick]);
      @(negedge clk);
      if (tpl_meta_valid) begin
        check("storm len", tpl_meta_len, storm_tmpl[pick].len);
        storm_reads++;
      end
      if (!arm_storm) ord_meta_rd_en = 1'b0;
    end
  end

  task automatic timed_commit(output int cycles);
    longint start = cycle;
    commit_expect(ERR_NONE);
    cycles = int'(cycle - start);
  endtask

  // RULE CASES
  task automatic rule_case(input string what, input tmpl_t t, input int code);
    load_descriptors(t);
    commit_expect(code);
    checks++;
    if (errors != 0) $display("rule case %s", what);
  endtask

  initial begin
    tmpl_t t;
    tmpl_t bad;
    logic [31:0] rdata;
    int index;

    rst = 1'b1;
    reg_req = 1'b0;
    reg_we = 1'b0;
    reg_addr = 20'd0;
    reg_wdata = 32'd0;
    reg_wstrb = 4'd0;
    reg_sel_template = 1'b0;
    bld_tpl_rd_req = 1'b0;
    bld_tpl_rd_en = 1'b0;
    bld_tpl_rd_addr = 12'd0;
    ord_meta_rd_en = 1'b0;
    ord_meta_rd_addr = 9'd0;
    ord_tmpl_busy = 4'd0;
    ord_tmpl_index = 36'd0;
    repeat (5) @(negedge clk);
    rst = 1'b0;

    // RANDOM TEMPLATES WITH BUILDER TRAFFIC
    for (int n = 0; n < RANDOM_TEMPLATES; n++) begin
      index = $urandom_range(511);
      t = random_template();
      reg_write(OFF_SELECT, index, 0);
      load_descriptors(t);
      fork
        load_payload(index, t);
        begin
          // builder reads to other templates take the port in between, and so do requests
          // that an abort withdraws
          repeat (300) begin
            @(negedge clk);
            bld_tpl_rd_req  = $urandom_range(3) == 0;
            bld_tpl_rd_en   = bld_tpl_rd_req && $urandom_range(7) != 0;
            bld_tpl_rd_addr = 12'($urandom_range(4095));
          end
          bld_tpl_rd_req = 1'b0;
          bld_tpl_rd_en  = 1'b0;
        end
      join
      commit_expect(ERR_NONE);
      apply_body_length(t);
      check_meta(index, t);
      check_rows(index, t);
      reg_read(OFF_PAYLOAD + 4 * (t.body_off / 4), rdata);
      check("payload read back", rdata, {
            t.payload[(t.body_off/4)*4+3],
            t.payload[(t.body_off/4)*4+2],
            t.payload[(t.body_off/4)*4+1],
            t.payload[(t.body_off/4)*4]
            });
    end

    // COMMIT RULES
    index = 9'h1f3;
    reg_write(OFF_SELECT, index, 0);
    t = plain_template(100);
    load_payload(index, t);
    t.fld_en[0] = 1;
    t.fld_kind[0] = 0;
    t.fld_width[0] = 4;
    t.fld_off[0] = 10;
    t.fld_limit[0] = 1000;
    rule_case("good", t, ERR_NONE);
    bad = t;
    bad.len = 0;
    rule_case("zero length", bad, ERR_LEN);
    bad.len = 256;
    rule_case("longest length", bad, ERR_NONE);
    bad.len = 257;
    rule_case("length past 256", bad, ERR_LEN);
    bad = t;
    bad.fld_width[0] = 3;
    rule_case("binary width 3", bad, ERR_KIND);
    bad = t;
    bad.fld_kind[0] = 3;
    rule_case("kind 3", bad, ERR_KIND);
    bad = t;
    bad.fld_off[0] = 98;
    rule_case("field past length", bad, ERR_BOUNDS);
    bad = t;
    bad.fld_en[1] = 1;
    bad.fld_kind[1] = 2;
    bad.fld_width[1] = 6;
    bad.fld_off[1] = 12;
    bad.fld_limit[1] = 99;
    rule_case("overlap", bad, ERR_OVERLAP);
    bad = t;
    bad.fld_limit[0] = 64'h8000_0000;
    rule_case("binary limit", bad, ERR_LIMIT);
    bad = t;
    bad.fld_kind[0] = 2;
    bad.fld_width[0] = 4;
    bad.fld_limit[0] = 1000;
    rule_case("ascii limit", bad, ERR_LIMIT);
    bad = t;
    bad.slot_en = 1;
    bad.slot_off = 28;
    rule_case("slot too close", bad, ERR_BALANCE);
    bad.slot_off = 29;
    rule_case("slot at 16 bytes", bad, ERR_NONE);
    bad.trl_en  = 1;
    bad.trl_off = 80;
    rule_case("trailer with slot", bad, ERR_FIX_BALANCE);
    bad = t;
    bad.trl_en = 1;
    bad.trl_off = 15;
    rule_case("field after 10=", bad, ERR_FIX);
    bad = t;
    bad.body_en = 1;
    bad.body_digits = 1;
    bad.body_off = 0;
    bad.trl_en = 1;
    bad.trl_off = 80;
    rule_case("body length too long for one digit", bad, ERR_FIX);

    // BUSY TEMPLATE
    rule_case("good again", t, ERR_NONE);
    ord_tmpl_busy  = 4'b0100;
    ord_tmpl_index = 36'(index) << 18;
    @(negedge clk);
    reg_write(OFF_PAYLOAD, 32'h1234_5678, 1);
    reg_write(OFF_CMD, 2, 1);
    reg_write(OFF_CMD, 1, 1);
    reg_read(OFF_STATUS, rdata);
    check("busy bit", rdata[1], 1);
    check("refused bit", rdata[8], 1);
    check("still valid", rdata[0], 1);
    ord_tmpl_busy = 4'b0000;
    reg_write(OFF_CMD, 2, 0);
    reg_read(OFF_STATUS, rdata);
    check("invalidated", rdata[0], 0);
    read_meta(index);
    check("meta valid after invalidate", tpl_meta_valid, 0);
    rule_case("commit again", t, ERR_NONE);
    reg_write(OFF_PAYLOAD + 8, 32'hdead_beef, 0);
    reg_read(OFF_STATUS, rdata);
    check("payload write invalidates", rdata[0], 0);

    // UNMAPPED AND BAD COMMAND
    begin
      bit err;
      reg_access(1'b0, 'h0f0, 32'd0, 4'h0, rdata, err);
      check("unmapped read error", err, 1);
    end
    reg_write(OFF_CMD, 7, 1);

    // COMMITS UNDER ARM READS ON EVERY EDGE
    begin
      int quiet_cycles;
      int storm_cycles[2];
      storm_index = '{9'h010, 9'h011, 9'h012};
      for (int k = 0; k < 3; k++) storm_tmpl[k] = plain_template(100 + k);
      reg_write(OFF_SELECT, storm_index[2], 0);
      load_descriptors(storm_tmpl[2]);
      load_payload(storm_index[2], storm_tmpl[2]);
      timed_commit(quiet_cycles);
      for (int k = 0; k < 2; k++) begin
        reg_write(OFF_SELECT, storm_index[k], 0);
        load_descriptors(storm_tmpl[k]);
        load_payload(storm_index[k], storm_tmpl[k]);
      end
      arm_storm = 1'b1;
      for (int k = 0; k < 2; k++) begin
        reg_write(OFF_SELECT, storm_index[k], 0);
        load_descriptors(storm_tmpl[k]);
        timed_commit(storm_cycles[k]);
        check("commit time under ARM reads", storm_cycles[k], quiet_cycles);
      end
      repeat (20) @(negedge clk);
      arm_storm = 1'b0;
      repeat (3) @(negedge clk);
      if (storm_reads < 20) $error("too few valid reads during the ARM storm: %0d", storm_reads);
    end

    // RESET DURING A COMMIT, ACCESS IN THE FIRST CYCLE AFTER
    reg_write(OFF_SELECT, index, 0);
    @(negedge clk);
    reg_req = 1'b1;
    reg_we = 1'b1;
    reg_addr = 20'(REGION + OFF_CMD);
    reg_wdata = 32'd1;
    reg_wstrb = 4'hf;
    reg_sel_template = 1'b1;
    @(negedge clk);
    reg_req = 1'b0;
    reg_sel_template = 1'b0;
    repeat (6) @(negedge clk);
    rst = 1'b1;
    @(negedge clk);
    check("no ack in reset", template_reg_ack, 0);
    rst = 1'b0;
    reg_read(OFF_STATUS, rdata);
    check("status after reset", rdata, 0);
    read_meta(index);
    check("invalid after reset", tpl_meta_valid, 0);

    $display("PASS tb_mst_tmpl_store checks=%0d", checks);
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $finish;
  end

endmodule
