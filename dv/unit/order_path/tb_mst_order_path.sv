// Unit test of the order path: template store, order control and patcher against models.
`timescale 1ns / 1ps

module tb_mst_order_path #(
    parameter integer SPEC_EN = 1
);

  localparam integer WATCHDOG_CYCLES = 2_000_000;
  localparam integer STATUS_TIMEOUT = 400;
  localparam integer ACK_TIMEOUT = 200;
  localparam integer CAMPAIGN_ORDERS = 300;
  localparam integer INITIAL_CREDITS = 64;
  localparam integer IPG_CYCLES = 3;
  localparam integer SPEC_TARGET = 3;
  localparam integer CONS_TARGET = 8;

  localparam int REGION = 'h40000;
  localparam int OFF_SELECT = 'h000;
  localparam int OFF_CMD = 'h004;
  localparam int OFF_STATUS = 'h008;
  localparam int OFF_LEN = 'h00c;
  localparam int OFF_BODYLEN = 'h010;
  localparam int OFF_TRAILER = 'h014;
  localparam int OFF_BALANCE = 'h018;
  localparam int OFF_FIELD = 'h020;
  localparam int OFF_PAYLOAD = 'h100;

  localparam int OP_ARM = 0;
  localparam int OP_FIELD = 1;
  localparam int OP_CTRL = 2;

  localparam int ST_SENT = 0;
  localparam int ST_ABORTED = 1;
  localparam int ST_LATE_MISS = 2;
  localparam int ST_RANGE = 3;
  localparam int ST_SESS_RESET = 4;
  localparam int ST_REJ_TAG = 8;
  localparam int ST_REJ_SESSION = 9;
  localparam int ST_REJ_TEMPLATE = 10;
  localparam int ST_REJ_BLOCKS = 11;
  localparam int ST_REJ_WAITING = 12;
  localparam int ST_PROTOCOL = 13;
  localparam int ST_REJ_THROTTLED = 14;

  localparam int THR_SEL_EN = 0;
  localparam int THR_SEL_BURST = 1;
  localparam int THR_SEL_PERIOD = 2;
  localparam int THR_SEL_HOST = 3;
  localparam int THR_TICK = 64;

  localparam int FK_BE = 0;
  localparam int FK_LE = 1;
  localparam int FK_ASCII = 2;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst;
  logic s_strat_valid;
  wire s_strat_ready;
  logic [1:0] s_strat_op;
  logic [1:0] s_strat_tag;
  logic [5:0] s_strat_session;
  logic [2:0] s_strat_template;
  logic [1:0] s_strat_field;
  logic [63:0] s_strat_value;
  logic s_strat_commit;
  logic s_strat_abort;
  wire m_strat_status_valid;
  wire [1:0] m_strat_status_tag;
  wire [15:0] m_strat_status_order_id;
  wire [5:0] m_strat_status_session;
  wire [3:0] m_strat_status_code;
  logic reg_req;
  logic reg_we;
  logic [19:0] reg_addr;
  logic [31:0] reg_wdata;
  logic [3:0] reg_wstrb;
  logic reg_sel_template;
  wire template_reg_ack;
  wire [31:0] template_reg_rdata;
  wire template_reg_err;
  logic bld_tpl_rd_en;
  logic [11:0] bld_tpl_rd_addr;
  wire [255:0] tpl_rd_data;
  wire ord_meta_rd_en;
  wire [8:0] ord_meta_rd_addr;
  wire tpl_meta_valid;
  wire [8:0] tpl_meta_len;
  wire [15:0] tpl_meta_psum;
  wire [15:0] tpl_meta_lsum;
  wire [7:0] tpl_meta_fixsum;
  wire [3:0] tpl_meta_fld_en;
  wire [7:0] tpl_meta_fld_kind;
  wire [31:0] tpl_meta_fld_off;
  wire [19:0] tpl_meta_fld_width;
  wire [15:0] tpl_meta_fld_scale;
  wire [255:0] tpl_meta_fld_limit;
  wire tpl_meta_slot_en;
  wire [7:0] tpl_meta_slot_off;
  wire [15:0] tpl_meta_slot_value;
  wire tpl_meta_trl_en;
  wire [7:0] tpl_meta_trl_off;
  wire [3:0] ord_tmpl_busy;
  wire [35:0] ord_tmpl_index;
  logic [63:0] eng_sendable;
  // A session with a close pending still sends its armed orders, so starts follow this.
  logic [63:0] eng_data_ok;
  logic [63:0] stb_spec_mode;
  logic [63:0] stb_vlan_on_vec;
  logic eng_reset_stb;
  logic [5:0] eng_reset_session;
  wire [5:0] ord_uw_session;
  wire [16:0] sqa_uw_bytes;
  wire sqa_uw_idle;
  wire ord_blocked_valid;
  wire [5:0] ord_blocked_session;
  logic eng_una_valid = 1'b0;
  logic [5:0] eng_una_session = 6'd0;
  wire ord_rsv_req;
  wire [1:0] ord_rsv_count;
  wire rtb_rsv_ok;
  wire ord_rsv_release;
  wire [3:0] ord_rsv_release_count;
  logic sch_order_ok;
  logic mtx_next_lane4;
  wire ord_pending;
  wire ord_start;
  wire [1:0] ord_start_tag;
  wire [5:0] ord_start_session;
  wire [2:0] ord_start_tmpl;
  wire [8:0] ord_start_len;
  wire [15:0] ord_start_psum;
  wire ord_start_lane4;
  wire [63:0] ord_busy;
  wire ord_evt_valid;
  wire [23:0] ord_evt_arm_time;
  wire [2:0] ord_evt_kind;
  wire [1:0] ord_evt_tag;
  wire [5:0] ord_evt_session;
  wire [15:0] ord_evt_order_id;
  wire [3:0] ord_evt_status;
  wire ord_fld_wr;
  wire [1:0] ord_fld_tag;
  wire [1:0] ord_fld_index;
  wire [63:0] ord_fld_value;
  wire ord_open_req;
  wire [1:0] ord_open_tag;
  wire [5:0] ord_open_session;
  wire [15:0] ord_open_order_id;
  wire [3:0] ord_slot_commit;
  wire [3:0] ord_slot_kill;
  wire [3:0] pt_rc_busy;
  wire [3:0] pt_rc_fail;
  wire pt_done_valid;
  wire [1:0] pt_done_tag;
  wire pt_done_good;
  wire [3:0] pt_done_code;
  logic bld_valid;
  logic [63:0] bld_data;
  logic bld_first;
  logic bld_last;
  logic bld_order;
  logic [1:0] bld_tag;
  logic [6:0] bld_payload_pos;
  logic [6:0] bld_csum_pos;
  logic [15:0] bld_tcp_sum;
  wire [63:0] pt_data;
  wire pt_abort;
  wire [15:0] pt_payload_sum;
  wire [8:0] pt_payload_len;
  wire [5:0] pt_session;
  logic thr_wr_valid;
  logic [5:0] thr_wr_session;
  logic [1:0] thr_wr_sel;
  logic [15:0] thr_wr_data;
  logic thr_open_valid;
  logic [5:0] thr_open_session;
  logic [5:0] thr_rd_session;
  wire thr_rd_en;
  wire thr_rd_host;
  wire [9:0] thr_rd_burst;
  wire [15:0] thr_rd_period;
  wire [9:0] thr_rd_tokens;
  logic [63:0] rtb_host_pending;
  logic [63:0] rtb_host_behind;
  wire [63:0] thr_host_ok;
  logic sch_thr_take;
  logic [5:0] sch_thr_take_session;
  logic sch_thr_return;
  logic sch_thr_spend;
  logic [63:0] sch_host_served;
  logic ins_evt_hold;
  wire evt_taken = ord_evt_valid && !ins_evt_hold;  // the instrumentation takes the head

  always #1.28 clk = ~clk;

  // DESIGN
  mst_tmpl_store u_store (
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
      .bld_tpl_rd_req     (bld_tpl_rd_en),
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

  mst_order_ctrl #(
      .SPEC_EN(SPEC_EN)
  ) u_ord (
      .clk                    (clk),
      .rst                    (rst),
      .s_strat_valid          (s_strat_valid),
      .s_strat_ready          (s_strat_ready),
      .s_strat_op             (s_strat_op),
      .s_strat_tag            (s_strat_tag),
      .s_strat_session        (s_strat_session),
      .s_strat_template       (s_strat_template),
      .s_strat_field          (s_strat_field),
      .s_strat_value          (s_strat_value),
      .s_strat_commit         (s_strat_commit),
      .s_strat_abort          (s_strat_abort),
      .m_strat_status_valid   (m_strat_status_valid),
      .m_strat_status_tag     (m_strat_status_tag),
      .m_strat_status_order_id(m_strat_status_order_id),
      .m_strat_status_session (m_strat_status_session),
      .m_strat_status_code    (m_strat_status_code),
      .ord_meta_rd_en         (ord_meta_rd_en),
      .ord_meta_rd_addr       (ord_meta_rd_addr),
      .tpl_meta_valid         (tpl_meta_valid),
      .tpl_meta_len           (tpl_meta_len),
      .tpl_meta_psum          (tpl_meta_psum),
      .tpl_meta_fld_en        (tpl_meta_fld_en),
      .tpl_meta_fld_kind      (tpl_meta_fld_kind),
      .tpl_meta_slot_en       (tpl_meta_slot_en),
      .tpl_meta_trl_en        (tpl_meta_trl_en),
      .ord_tmpl_busy          (ord_tmpl_busy),
      .ord_tmpl_index         (ord_tmpl_index),
      .eng_sendable           (eng_sendable),
      .eng_data_ok            (eng_data_ok),
      .stb_spec_mode          (stb_spec_mode),
      .stb_vlan_on_vec        (stb_vlan_on_vec),
      .eng_reset_stb          (eng_reset_stb),
      .eng_reset_session      (eng_reset_session),
      .ord_uw_session         (ord_uw_session),
      .sqa_uw_bytes           (sqa_uw_bytes),
      .sqa_uw_idle            (sqa_uw_idle),
      .ord_blocked_valid      (ord_blocked_valid),
      .ord_blocked_session    (ord_blocked_session),
      .eng_una_valid          (eng_una_valid),
      .eng_una_session        (eng_una_session),
      .ord_rsv_req            (ord_rsv_req),
      .ord_rsv_count          (ord_rsv_count),
      .rtb_rsv_ok             (rtb_rsv_ok),
      .ord_rsv_release        (ord_rsv_release),
      .ord_rsv_release_count  (ord_rsv_release_count),
      .sch_order_ok           (sch_order_ok),
      .mtx_next_lane4         (mtx_next_lane4),
      .ord_pending            (ord_pending),
      .ord_start              (ord_start),
      .ord_start_tag          (ord_start_tag),
      .ord_start_session      (ord_start_session),
      .ord_start_tmpl         (ord_start_tmpl),
      .ord_start_len          (ord_start_len),
      .ord_start_psum         (ord_start_psum),
      .ord_start_lane4        (ord_start_lane4),
      .ord_busy               (ord_busy),
      .ord_evt_valid          (ord_evt_valid),
      .ord_evt_kind           (ord_evt_kind),
      .ord_evt_tag            (ord_evt_tag),
      .ord_evt_session        (ord_evt_session),
      .ord_evt_order_id       (ord_evt_order_id),
      .ord_evt_status         (ord_evt_status),
      .ord_evt_arm_time       (ord_evt_arm_time),
      .cycle_count_low        (cyc[23:0]),
      .ord_fld_wr             (ord_fld_wr),
      .ord_fld_tag            (ord_fld_tag),
      .ord_fld_index          (ord_fld_index),
      .ord_fld_value          (ord_fld_value),
      .ord_open_req           (ord_open_req),
      .ord_open_tag           (ord_open_tag),
      .ord_open_session       (ord_open_session),
      .ord_open_order_id      (ord_open_order_id),
      .ord_slot_commit        (ord_slot_commit),
      .ord_slot_kill          (ord_slot_kill),
      .pt_rc_busy             (pt_rc_busy),
      .pt_rc_fail             (pt_rc_fail),
      .pt_done_valid          (pt_done_valid),
      .pt_done_tag            (pt_done_tag),
      .pt_done_good           (pt_done_good),
      .pt_done_code           (pt_done_code),
      .cfg_thr_tick_cycles    (16'(THR_TICK)),
      .thr_wr_valid           (thr_wr_valid),
      .thr_wr_session         (thr_wr_session),
      .thr_wr_sel             (thr_wr_sel),
      .thr_wr_data            (thr_wr_data),
      .thr_open_valid         (thr_open_valid),
      .thr_open_session       (thr_open_session),
      .thr_rd_session         (thr_rd_session),
      .thr_rd_en              (thr_rd_en),
      .thr_rd_host            (thr_rd_host),
      .thr_rd_burst           (thr_rd_burst),
      .thr_rd_period          (thr_rd_period),
      .thr_rd_tokens          (thr_rd_tokens),
      .rtb_host_pending       (rtb_host_pending),
      .rtb_host_behind        (rtb_host_behind),
      .thr_host_ok            (thr_host_ok),
      .sch_thr_take           (sch_thr_take),
      .sch_thr_take_session   (sch_thr_take_session),
      .sch_thr_return         (sch_thr_return),
      .sch_thr_spend          (sch_thr_spend),
      .sch_host_served        (sch_host_served),
      .ins_evt_hold           (ins_evt_hold)
  );

  mst_patcher #(
      .SPEC_EN(SPEC_EN)
  ) u_pt (
      .clk                (clk),
      .rst                (rst),
      .ord_fld_wr         (ord_fld_wr),
      .ord_fld_tag        (ord_fld_tag),
      .ord_fld_index      (ord_fld_index),
      .ord_fld_value      (ord_fld_value),
      .ord_open_req       (ord_open_req),
      .rtb_rsv_ok         (rtb_rsv_ok),
      .ord_open_tag       (ord_open_tag),
      .ord_open_session   (ord_open_session),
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
      .ord_start          (ord_start),
      .ord_start_tag      (ord_start_tag),
      .ord_slot_commit    (ord_slot_commit),
      .ord_slot_kill      (ord_slot_kill),
      .pt_rc_busy         (pt_rc_busy),
      .pt_rc_fail         (pt_rc_fail),
      .pt_done_valid      (pt_done_valid),
      .pt_done_tag        (pt_done_tag),
      .pt_done_good       (pt_done_good),
      .pt_done_code       (pt_done_code),
      .bld_valid          (bld_valid),
      .bld_data           (bld_data),
      .bld_first          (bld_first),
      .bld_last           (bld_last),
      .bld_order          (bld_order),
      .bld_tag            (bld_tag),
      .bld_payload_pos    (bld_payload_pos),
      .bld_csum_pos       (bld_csum_pos),
      .bld_tcp_sum        (bld_tcp_sum),
      .pt_data            (pt_data),
      .pt_abort           (pt_abort),
      .pt_payload_sum     (pt_payload_sum),
      .pt_payload_len     (pt_payload_len),
      .pt_session         (pt_session)
  );

  // CYCLES AND CHECKS
  // cyc holds the number of the last rising edge; a sampler at an edge sees cyc + 1.
  longint cyc = 0;
  integer checks = 0;
  integer errors = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cyc);
  end

  task automatic check(input string what, input longint got, input longint expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $error("%s: got %0h expected %0h (cycle %0d)", what, got, expected, cyc);
    end
  endtask

  function automatic bit [15:0] fold(input longint unsigned total);
    longint unsigned value = total;
    while (value > 64'hffff) value = (value & 64'hffff) + (value >> 16);
    return value[15:0];
  endfunction

  // TEMPLATE REFERENCE
  typedef struct {
    bit loaded;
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

  tmpl_t templates[512];

  function automatic tmpl_t empty_template(input int len);
    tmpl_t t;
    t.loaded = 1;
    t.len = len;
    for (int i = 0; i < 256; i++) t.payload[i] = (i < len) ? 8'(32 + $urandom_range(90)) : 8'd0;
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

  function automatic void add_field(inout tmpl_t t, input int f, input int kind, input int off,
                                    input int width, input int scale, input longint unsigned limit);
    t.fld_en[f] = 1;
    t.fld_kind[f] = kind;
    t.fld_off[f] = off;
    t.fld_width[f] = width;
    t.fld_scale[f] = scale;
    t.fld_limit[f] = limit;
  endfunction

  // REGISTER BUS
  task automatic reg_access(input bit we, input int offset, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited = 0;
    @(negedge clk);
    reg_req = 1'b1;
    reg_we = we;
    reg_addr = 20'(REGION + offset);
    reg_wdata = wdata;
    reg_wstrb = 4'hf;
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
  endtask

  task automatic reg_write(input int offset, input logic [31:0] wdata, input bit expect_err);
    logic [31:0] rdata;
    bit err;
    reg_access(1'b1, offset, wdata, rdata, err);
    check($sformatf("register write %0h error", offset), err, expect_err);
  endtask

  task automatic load_template(input int session, input int tmpl, input tmpl_t t);
    int index = session * 8 + tmpl;
    int value;
    tmpl_t stored = t;
    reg_write(OFF_SELECT, index, 0);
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
    for (int w = 0; w < (t.len + 3) / 4; w++) begin
      reg_write(OFF_PAYLOAD + 4 * w, {
                t.payload[4*w+3], t.payload[4*w+2], t.payload[4*w+1], t.payload[4*w]}, 0);
    end
    reg_write(OFF_CMD, 1, 0);
    if (stored.body_en) begin
      value = (stored.trl_off - 3) - (stored.body_off + stored.body_digits + 1);
      for (int d = stored.body_digits - 1; d >= 0; d--) begin
        stored.payload[stored.body_off+d] = 8'h30 + value % 10;
        value = value / 10;
      end
    end
    templates[index] = stored;
  endtask

  // FIELD ENCODING REFERENCE
  function automatic string ascii_text(input longint value, input int width, input int scale);
    string digits;
    string text;
    longint magnitude = (value < 0) ? -value : value;
    int digit_chars = width - ((scale > 0) ? 1 : 0);
    digits = $sformatf("%0d", magnitude);
    while (digits.len() < digit_chars) digits = {"0", digits};
    if (scale > 0) begin
      text = {
        digits.substr(0, digit_chars - scale - 1),
        ".",
        digits.substr(digit_chars - scale, digit_chars - 1)
      };
    end else begin
      text = digits;
    end
    if (value < 0) text[0] = "-";
    return text;
  endfunction

  function automatic byte unsigned field_byte(input tmpl_t t, input int f, input longint value,
                                              input int k);
    string text;
    case (t.fld_kind[f])
      FK_BE: return 8'(value >> (8 * (t.fld_width[f] - 1 - k)));
      FK_LE: return 8'(value >> (8 * k));
      default: begin
        text = ascii_text(value, t.fld_width[f], t.fld_scale[f]);
        return text[k];
      end
    endcase
  endfunction

  // SESSION MODELS
  int uw[64];
  int credits;
  assign sqa_uw_bytes = 17'(uw[ord_uw_session]);

  // Nothing is in flight in this bench, so every window-blocked order asks for a probe once.
  assign sqa_uw_idle  = 1'b1;
  int blocked_count;
  int blocked_session;
  int blocked_of[64];
  always @(posedge clk) begin
    if (rst) begin
      blocked_count <= 0;
    end else if (ord_blocked_valid) begin
      blocked_count   <= blocked_count + 1;
      blocked_session <= ord_blocked_session;
      blocked_of[ord_blocked_session] <= blocked_of[ord_blocked_session] + 1;
    end
  end

  // Window updates of the engine. The read port shows the new window from the next cycle on.
  task automatic window_update(input int session, input int bytes);
    @(negedge clk);
    eng_una_valid   = 1'b1;
    eng_una_session = 6'(session);
    @(negedge clk);
    eng_una_valid = 1'b0;
    uw[session]   = bytes;
  endtask
  assign rtb_rsv_ok = credits >= ord_rsv_count;

  bit vlan_on[64];
  bit ts_on  [64];

  always_comb for (int s = 0; s < 64; s++) stb_vlan_on_vec[s] = vlan_on[s];

  always @(posedge clk) begin
    if (ord_rsv_req && rtb_rsv_ok)
      credits <= credits - ord_rsv_count + (ord_rsv_release ? ord_rsv_release_count : 0);
    else if (ord_rsv_release) credits <= credits + ord_rsv_release_count;
  end

  // ORDER BOOKKEEPING
  typedef struct {
    int session;
    int tmpl;
    longint value[4];
    longint arm_edge;
    longint commit_edge;
    bit spec;
  } order_t;

  order_t orders[4];

  // BUILDER AND SCHEDULER MODEL
  typedef struct {
    int tag;
    int session;
    int tmpl;
    int shift;
    int frame_len;
    int seg_start;
    int payload_pos;
    int csum_pos;
    byte unsigned wbytes[512];
    int words;
    bit [15:0] tcp_sum;
    longint start_edge;
    longint pseudo;
  } frame_t;

  frame_t frames[$];
  frame_t cur_frame;
  frame_t preset_frame;  // built in advance for the 0xFFFF case
  bit preset_pending = 0;
  bit [15:0] last_csum;
  bit building = 0;
  int word_at = 0;
  int ipg = 0;
  bit abort_seen = 0;
  bit link_hold = 0;

  function automatic frame_t build_frame(input int tag, input int session, input int tmpl,
                                         input bit lane4);
    frame_t fr;
    tmpl_t t = templates[session*8+tmpl];
    byte unsigned hdr[80];
    int n = 0;
    int tcp_len = ts_on[session] ? 32 : 20;
    int ip_total = 20 + tcp_len + t.len;
    longint unsigned total = 0;
    fr.tag = tag;
    fr.session = session;
    fr.tmpl = tmpl;
    fr.shift = lane4 ? 4 : 0;
    // ethernet
    hdr[n++] = 8'h02;
    for (int i = 0; i < 4; i++) hdr[n++] = 8'($urandom_range(255));
    hdr[n++] = 8'(session);
    hdr[n++] = 8'h02;
    for (int i = 0; i < 5; i++) hdr[n++] = 8'h10 + 8'(i);
    if (vlan_on[session]) begin
      hdr[n++] = 8'h81;
      hdr[n++] = 8'h00;
      hdr[n++] = 8'h00;
      hdr[n++] = 8'(session);
    end
    hdr[n++] = 8'h08;
    hdr[n++] = 8'h00;
    // ipv4
    fr.seg_start = n + 20;
    hdr[n++] = 8'h45;
    hdr[n++] = 8'h00;
    hdr[n++] = 8'(ip_total >> 8);
    hdr[n++] = 8'(ip_total);
    for (int i = 0; i < 2; i++) hdr[n++] = 8'($urandom_range(255));
    hdr[n++] = 8'h40;
    hdr[n++] = 8'h00;
    hdr[n++] = 8'h40;
    hdr[n++] = 8'h06;
    hdr[n++] = 8'h00;
    hdr[n++] = 8'h00;
    for (int i = 0; i < 8; i++) hdr[n++] = 8'($urandom_range(255));
    // tcp with a zero checksum field
    for (int i = 0; i < 12; i++) hdr[n++] = 8'($urandom_range(255));
    hdr[n++] = 8'(tcp_len / 4) << 4;
    hdr[n++] = 8'h18;
    hdr[n++] = 8'($urandom_range(255));
    hdr[n++] = 8'($urandom_range(255));
    hdr[n++] = 8'h00;
    hdr[n++] = 8'h00;
    hdr[n++] = 8'h00;
    hdr[n++] = 8'h00;
    if (ts_on[session]) begin
      hdr[n++] = 8'h01;
      hdr[n++] = 8'h01;
      hdr[n++] = 8'h08;
      hdr[n++] = 8'h0a;
      for (int i = 0; i < 8; i++) hdr[n++] = 8'($urandom_range(255));
    end
    fr.frame_len = n + t.len;
    fr.payload_pos = fr.shift + n;
    fr.csum_pos = fr.shift + fr.seg_start + 16;
    for (int i = 0; i < 512; i++) fr.wbytes[i] = 8'h55;
    for (int i = 0; i < n; i++) fr.wbytes[fr.shift+i] = hdr[i];
    for (int i = 0; i < t.len; i++) fr.wbytes[fr.shift+n+i] = t.payload[i];
    fr.words  = (fr.shift + fr.frame_len + 7) / 8;
    // pseudo-header: addresses, protocol, TCP length
    fr.pseudo = 0;
    for (int i = 0; i < 8; i += 2) begin
      fr.pseudo += {hdr[fr.seg_start-8+i], hdr[fr.seg_start-7+i]};
    end
    fr.pseudo += 6 + tcp_len + t.len;
    total = fr.pseudo;
    for (int i = fr.seg_start; i < fr.frame_len; i++) begin
      total += (((i - fr.seg_start) % 2) == 0) ? (longint'(fr.wbytes[fr.shift+i]) << 8) :
          longint'(fr.wbytes[fr.shift+i]);
    end
    fr.tcp_sum = fold(total);
    return fr;
  endfunction

  task automatic drive_word(input frame_t fr, input int k);
    bld_valid = 1'b1;
    for (int lane = 0; lane < 8; lane++) begin
      int pos = k * 8 + lane;
      bld_data[lane*8+:8] = fr.wbytes[pos];
    end
    bld_first = k == 0;
    bld_last = k == fr.words - 1;
    bld_order = 1'b1;
    bld_tag = 2'(fr.tag);
    bld_payload_pos = 7'(fr.payload_pos);
    bld_csum_pos = 7'(fr.csum_pos);
    bld_tcp_sum = fr.tcp_sum;
  endtask

  always @(negedge clk) begin
    if (rst) begin
      building = 0;
      bld_valid = 1'b0;
      bld_first = 1'b0;
      bld_last = 1'b0;
      ipg = 0;
    end else if (building) begin
      if (abort_seen || word_at >= cur_frame.words) begin
        building = 0;
        bld_valid = 1'b0;
        bld_first = 1'b0;
        bld_last = 1'b0;
        ipg = IPG_CYCLES;
      end else begin
        drive_word(cur_frame, word_at);
        word_at++;
      end
    end else begin
      bld_valid = 1'b0;
      bld_first = 1'b0;
      bld_last  = 1'b0;
      if (ipg > 0) ipg--;
      if (ord_start) begin
        tmpl_t t;
        t = templates[ord_start_session*8+ord_start_tmpl];
        check("start while link busy", ipg, 0);
        check("start length", ord_start_len, t.len);
        if (preset_pending) begin
          cur_frame = preset_frame;
          preset_pending = 0;
        end else begin
          cur_frame =
              build_frame(ord_start_tag, ord_start_session, ord_start_tmpl, ord_start_lane4);
        end
        cur_frame.start_edge = cyc;
        check("start placeholder sum", ord_start_psum, fold_payload(t));
        frames.push_back(cur_frame);
        building   = 1;
        abort_seen = 0;
        drive_word(cur_frame, 0);
        word_at = 1;
      end
    end
  end

  function automatic bit [15:0] fold_payload(input tmpl_t t);
    longint unsigned total = 0;
    for (int i = 0; i < t.len; i++) begin
      total += (i % 2 == 0) ? (longint'(t.payload[i]) << 8) : longint'(t.payload[i]);
    end
    return fold(total);
  endfunction

  always @(posedge clk) begin
    if (rst) sch_order_ok <= 1'b0;
    else sch_order_ok <= !building && ipg == 0 && !link_hold && !ord_start;
  end

  // MAC MODEL
  typedef struct {
    int tag;
    bit aborted;
    byte unsigned wbytes[512];
    int bytes;
    longint leave_edge;
    bit [15:0] payload_sum;
  } capture_t;

  capture_t captures[$];
  capture_t cap;
  bit capturing = 0;
  bit post_pending = 0;

  always @(posedge clk) begin
    if (rst) begin
      capturing = 0;
      post_pending = 0;
    end else begin
      if (post_pending) begin
        post_pending = 0;
        cap.aborted  = pt_abort;
        if (pt_abort) abort_seen = 1;
        captures.push_back(cap);
      end else if (pt_abort && !capturing && !(bld_valid && bld_first)) begin
        errors++;
        $error("pt_abort outside an order frame");
      end
      if (bld_valid && bld_first && bld_order) begin
        capturing = 1;
        cap.tag = bld_tag;
        cap.aborted = 0;
        cap.bytes = 0;
        cap.leave_edge = cyc + 1;
      end
      if (capturing && bld_valid) begin
        for (int lane = 0; lane < 8; lane++) cap.wbytes[cap.bytes+lane] = pt_data[lane*8+:8];
        cap.bytes += 8;
        if (pt_abort) begin
          capturing   = 0;
          cap.aborted = 1;
          abort_seen  = 1;
          captures.push_back(cap);
        end else if (bld_last) begin
          capturing = 0;
          cap.payload_sum = pt_payload_sum;
          post_pending = 1;
        end
      end
    end
  end

  // STATUS MONITOR
  typedef struct {
    int tag;
    int order_id;
    int session;
    int code;
    longint edge_no;
  } status_t;

  status_t statuses[$];
  status_t status_log[$];
  status_t event_log[$];
  int arm_events = 0;
  int commit_events = 0;

  // Edge of every accepted ARM beat by order id, which starts at 0 after reset
  longint arm_edge_of_id[int];
  int arm_ids = 0;
  int reject_times_checked = 0;
  always @(posedge clk) begin
    if (rst) begin
      arm_ids = 0;
      arm_edge_of_id.delete();
    end else if (s_strat_valid && s_strat_ready && s_strat_op == 2'(OP_ARM)) begin
      arm_edge_of_id[arm_ids] = cyc + 1;
      arm_ids++;
    end
  end

  // Final events must repeat the status beats in the same order, and a rejected ARM's event carries
  // the edge of its ARM.
  always @(posedge clk) begin
    if (!rst && evt_taken && ord_evt_kind == 3'd5 && (ord_evt_status >= ST_REJ_TAG &&
        ord_evt_status <= ST_REJ_WAITING || ord_evt_status == ST_REJ_THROTTLED)) begin
      reject_times_checked++;
      if (!arm_edge_of_id.exists(int'(ord_evt_order_id))) begin
        errors++;
        $error("rejected order %0d has no ARM", ord_evt_order_id);
      end else begin
        check("arm time of a rejected ARM", ord_evt_arm_time,
              24'(arm_edge_of_id[int'(ord_evt_order_id)]));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && evt_taken) begin
      status_t ev;
      ev.tag = ord_evt_tag;
      ev.order_id = ord_evt_order_id;
      ev.session = ord_evt_session;
      ev.code = ord_evt_status;
      ev.edge_no = cyc + 1;
      if (ord_evt_kind == 3'd0) arm_events++;
      else if (ord_evt_kind == 3'd1) commit_events++;
      else event_log.push_back(ev);
    end
  end

  always @(posedge clk) begin
    if (!rst && m_strat_status_valid) begin
      status_t st;
      st.tag = m_strat_status_tag;
      st.order_id = m_strat_status_order_id;
      st.session = m_strat_status_session;
      st.code = m_strat_status_code;
      st.edge_no = cyc + 1;
      statuses.push_back(st);
      status_log.push_back(st);
      if (st.code == ST_SENT) begin
        credits <= credits + ((templates[orders[st.tag].session*8+orders[st.tag].tmpl].len > 128) ?
                              2 : 1);
      end
    end
  end

  // ARM DECISIONS
  int arm_beats = 0;
  int arm_rejects = 0;
  int open_pulses = 0;

  always @(posedge clk) begin
    if (rst) begin
      arm_beats = 0;
      arm_rejects = 0;
      open_pulses = 0;
    end else begin
      if (s_strat_valid && s_strat_ready && s_strat_op == 2'(OP_ARM)) arm_beats++;
      if (ord_open_req && rtb_rsv_ok) open_pulses++;
      if (m_strat_status_valid && (m_strat_status_code >= ST_REJ_TAG &&
          m_strat_status_code <= ST_REJ_WAITING || m_strat_status_code == ST_REJ_THROTTLED))
        arm_rejects++;
    end
  end

  // A final decided on edge e is queued on e and its beat is sampled on e + 2.
  localparam int STATUS_DELAY = 2;

  task automatic expect_status(input int tag, input int code, input string what,
                               input longint decided_edge = -1, input int order_id = -1);
    int waited = 0;
    forever begin
      for (int i = 0; i < statuses.size(); i++) begin
        if (statuses[i].tag == tag) begin
          check({what, " status code"}, statuses[i].code, code);
          if (decided_edge >= 0) begin
            check({what, " status edge"}, statuses[i].edge_no, decided_edge + STATUS_DELAY);
          end
          if (order_id >= 0) check({what, " order id"}, statuses[i].order_id, order_id);
          statuses.delete(i);
          return;
        end
      end
      @(negedge clk);
      waited++;
      if (waited > STATUS_TIMEOUT) begin
        errors++;
        $error("%s: no status for tag %0d", what, tag);
        return;
      end
    end
  endtask

  // STRATEGY DRIVER
  longint last_accept;

  task automatic beat(input int op, input int tag, input int session, input int tmpl,
                      input int field, input longint value, input bit commit, input bit abort_flag);
    @(negedge clk);
    s_strat_valid = 1'b1;
    s_strat_op = 2'(op);
    s_strat_tag = 2'(tag);
    s_strat_session = 6'(session);
    s_strat_template = 3'(tmpl);
    s_strat_field = 2'(field);
    s_strat_value = value;
    s_strat_commit = commit;
    s_strat_abort = abort_flag;
    forever begin
      @(posedge clk);
      if (s_strat_ready) break;
    end
    last_accept = cyc + 1;
    s_strat_valid <= 1'b0;
  endtask

  // Waits so that the next beat is accepted exactly on the given edge.
  task automatic wait_for_edge(input longint edge_no);
    if (cyc >= edge_no - 1) begin
      errors++;
      $error("edge %0d already passed (cycle %0d)", edge_no, cyc);
    end
    while (cyc < edge_no - 2) @(negedge clk);
  endtask

  task automatic arm(input int tag, input int session, input int tmpl, input bit commit = 0,
                     input bit abort_flag = 0);
    beat(OP_ARM, tag, session, tmpl, 0, 0, commit, abort_flag);
    orders[tag].session = session;
    orders[tag].tmpl = tmpl;
    orders[tag].arm_edge = last_accept;
  endtask

  task automatic field(input int tag, input int f, input longint value, input bit commit = 0,
                       input bit abort_flag = 0);
    beat(OP_FIELD, tag, 0, 0, f, value, commit, abort_flag);
    orders[tag].value[f] = value;
    if (commit) orders[tag].commit_edge = last_accept;
  endtask

  task automatic ctrl(input int tag, input bit commit, input bit abort_flag);
    beat(OP_CTRL, tag, 0, 0, 0, 0, commit, abort_flag);
    if (commit) orders[tag].commit_edge = last_accept;
  endtask

  // FRAME CHECK
  // Compares a good frame with the template, the values sent and an RFC 1071 byte-serial sum.
  task automatic check_frame(input capture_t c, input frame_t fr, input int tag);
    tmpl_t t = templates[fr.session*8+fr.tmpl];
    byte unsigned expect_wire[512];
    longint unsigned total;
    longint unsigned payload_total = 0;
    int fix_total = 0;
    int pay = fr.payload_pos;
    bit [15:0] csum_sent;
    bit [15:0] csum_expect;
    for (int i = 0; i < 512; i++) expect_wire[i] = fr.wbytes[i];
    for (int f = 0; f < 4; f++) begin
      if (!t.fld_en[f]) continue;
      for (int k = 0; k < t.fld_width[f]; k++) begin
        expect_wire[pay+t.fld_off[f]+k] = field_byte(t, f, orders[tag].value[f], k);
      end
    end
    if (t.trl_en) begin
      for (int i = 0; i < t.trl_off - 3; i++) fix_total += expect_wire[pay+i];
      fix_total = fix_total % 256;
      expect_wire[pay+t.trl_off] = 8'h30 + fix_total / 100;
      expect_wire[pay+t.trl_off+1] = 8'h30 + (fix_total / 10) % 10;
      expect_wire[pay+t.trl_off+2] = 8'h30 + fix_total % 10;
    end
    // checksum field as the reference computes it
    total = fr.pseudo;
    for (int i = fr.seg_start; i < fr.frame_len; i++) begin
      int wi = fr.shift + i;
      byte unsigned value = (wi == fr.csum_pos || wi == fr.csum_pos + 1) ? 8'd0 : expect_wire[wi];
      if (t.slot_en && wi >= pay + t.slot_off && wi < pay + t.slot_off + 2) value = c.wbytes[wi];
      total += (((i - fr.seg_start) % 2) == 0) ? (longint'(value) << 8) : longint'(value);
    end
    csum_sent   = {c.wbytes[fr.csum_pos], c.wbytes[fr.csum_pos+1]};
    last_csum   = csum_sent;
    csum_expect = t.slot_en ? ~fr.tcp_sum : ~fold(total);
    if (t.slot_en) check("header checksum with a balance slot", csum_sent, csum_expect);
    else check("TCP checksum", csum_sent, csum_expect);
    expect_wire[fr.csum_pos]   = csum_sent[15:8];
    expect_wire[fr.csum_pos+1] = csum_sent[7:0];
    if (t.slot_en) begin
      expect_wire[pay+t.slot_off]   = c.wbytes[pay+t.slot_off];
      expect_wire[pay+t.slot_off+1] = c.wbytes[pay+t.slot_off+1];
    end
    // every byte of the frame
    for (int i = fr.shift; i < fr.shift + fr.frame_len; i++) begin
      checks++;
      if (c.wbytes[i] !== expect_wire[i]) begin
        errors++;
        $error("frame byte %0d: got %0h expected %0h", i - fr.shift, c.wbytes[i], expect_wire[i]);
      end
    end
    // the whole segment as sent must sum to 0xFFFF
    total = fr.pseudo;
    for (int i = fr.seg_start; i < fr.frame_len; i++) begin
      total += (((i - fr.seg_start) % 2) == 0) ? (longint'(c.wbytes[fr.shift+i]) << 8) :
          longint'(c.wbytes[fr.shift+i]);
    end
    check("segment sum", fold(total), 16'hffff);
    for (int i = 0; i < t.len; i++) begin
      payload_total += (i % 2 == 0) ? (longint'(c.wbytes[pay+i]) << 8) : longint'(c.wbytes[pay+i]);
    end
    check("payload sum", c.payload_sum, fold(payload_total));
  endtask

  // Waits for the frame of a tag on the wire and checks its verdict.
  task automatic expect_frame(input int tag, input bit good, input string what,
                              output longint leave_edge);
    int waited = 0;
    leave_edge = 0;
    while (captures.size() == 0) begin
      @(negedge clk);
      waited++;
      if (waited > STATUS_TIMEOUT) begin
        errors++;
        $error("%s: no frame", what);
        return;
      end
    end
    begin
      capture_t c = captures.pop_front();
      frame_t   fr = frames.pop_front();
      check({what, " frame tag"}, c.tag, tag);
      check({what, " frame verdict good"}, !c.aborted, good);
      leave_edge = c.leave_edge;
      last_start_edge = fr.start_edge;
      if (good && !c.aborted) check_frame(c, fr, tag);
    end
  endtask

  task automatic check_event_log();
    check("final events against status beats", event_log.size(), status_log.size());
    for (int i = 0; i < status_log.size() && i < event_log.size(); i++) begin
      check("event tag", event_log[i].tag, status_log[i].tag);
      check("event order id", event_log[i].order_id, status_log[i].order_id);
      check("event code", event_log[i].code, status_log[i].code);
    end
    check("one open per accepted ARM", open_pulses, arm_beats - arm_rejects);
    checks++;
    if (arm_events == 0 || commit_events == 0) begin
      errors++;
      $error("no arm or commit events");
    end
    event_log.delete();
    status_log.delete();
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic longint random_value(input tmpl_t t, input int f);
    longint limit = longint'(t.fld_limit[f]);
    longint magnitude = longint'({$urandom, $urandom}) & 64'h7fff_ffff_ffff_ffff;
    magnitude = magnitude % (limit + 1);
    return $urandom_range(1) ? -magnitude : magnitude;
  endfunction

  task automatic send_fields(input int tag, input bit commit_last);
    tmpl_t t = templates[orders[tag].session*8+orders[tag].tmpl];
    int last = -1;
    for (int f = 0; f < 4; f++) if (t.fld_en[f]) last = f;
    for (int f = 0; f < 4; f++) begin
      if (t.fld_en[f]) field(tag, f, random_value(t, f), commit_last && f == last);
    end
    if (last < 0 && commit_last) ctrl(tag, 1, 0);
  endtask

  // TEMPLATES
  localparam int S_SPEC = 1;
  localparam int S_CONS = 2;
  localparam int S_WAIT = 3;
  localparam int S_CLOSED = 4;
  localparam int S_LANES = 5;
  localparam int S_QUEUE = 6;
  localparam int S_VLAN = 7;
  localparam int S_THR = 8;  // conservative, throttled
  localparam int S_THR_SPEC = 9;  // speculative, throttled
  localparam int T_PLAIN = 0;
  localparam int T_FIX = 1;
  localparam int T_SLOT = 2;
  localparam int T_FIX_BIN = 3;
  int deadline_sessions[2] = '{S_SPEC, S_VLAN};
  localparam int T_NONE = 7;

  task automatic load_all_templates();
    tmpl_t t;
    string fix;
    int price_at;
    int qty_at;
    int body_at;
    int trailer_at;

    t = empty_template(64);
    add_field(t, 0, FK_BE, 6, 4, 0, 1_000_000);
    add_field(t, 1, FK_ASCII, 12, 9, 2, 9_999_999);
    add_field(t, 2, FK_LE, 31, 2, 0, 30_000);
    add_field(t, 3, FK_BE, 40, 2, 0, 32_767);
    for (int s = 1; s <= 9; s++) load_template(s, T_PLAIN, t);

    fix = {
      "8=FIX.4.2",
      8'h01,
      "9=000",
      8'h01,
      "35=D",
      8'h01,
      "49=SNDR",
      8'h01,
      "56=TRGT",
      8'h01,
      "44=PPPPPPPPP",
      8'h01,
      "38=QQQQQQ",
      8'h01,
      "54=1",
      8'h01,
      "10=000",
      8'h01
    };
    t = empty_template(fix.len());
    for (int i = 0; i < fix.len(); i++) t.payload[i] = fix[i];
    body_at = 12;
    price_at = 40;
    qty_at = 53;
    trailer_at = fix.len() - 4;
    t.body_en = 1;
    t.body_off = body_at;
    t.body_digits = 3;
    t.trl_en = 1;
    t.trl_off = trailer_at;
    add_field(t, 0, FK_ASCII, price_at, 9, 4, 9_999_999);
    add_field(t, 1, FK_ASCII, qty_at, 6, 0, 99_999);
    for (int s = 1; s <= 2; s++) load_template(s, T_FIX, t);
    load_template(S_VLAN, T_FIX, t);

    // the price as a binary field inside the FIX text
    add_field(t, 0, FK_BE, price_at, 4, 0, 1_000_000);
    load_template(S_SPEC, T_FIX_BIN, t);
    load_template(S_VLAN, T_FIX_BIN, t);

    t = empty_template(96);
    add_field(t, 0, FK_LE, 3, 8, 0, 64'h3fff_ffff_ffff_ffff);
    add_field(t, 1, FK_ASCII, 17, 10, 3, 99_999_999);
    t.slot_en  = 1;
    t.slot_off = 61;
    for (int s = 1; s <= 2; s++) load_template(s, T_SLOT, t);
    load_template(S_THR_SPEC, T_SLOT, t);

    // one template per byte lane of the binary field
    for (int k = 0; k < 8; k++) begin
      t = empty_template(128);
      add_field(t, 0, FK_BE, 40 + k, 1, 0, 100);
      add_field(t, 1, FK_ASCII, 64 + k, 3, 0, 99);
      t.slot_en  = 1;
      t.slot_off = 120;
      load_template(S_LANES, k, t);
    end
  endtask

  function automatic bit spec_active(input int session);
    return SPEC_EN != 0 && stb_spec_mode[session];
  endfunction

  // MEASURED LATENCIES
  longint spec_latency_max = 0;
  longint cons_latency_max = 0;
  longint spec_start_max = 0;
  longint cons_start_max = 0;
  longint last_start_edge;

  // TESTS
  task automatic test_basic(input int session, input int tmpl, input bit lane4, input string what,
                            input int tag = 0);
    longint leave;
    bit hold;
    // Without a balance slot every field must be in the header checksum, so a speculative order
    // of that kind is tested with the link held until its fields are in.
    hold = spec_active(session) && !templates[session*8+tmpl].slot_en;
    mtx_next_lane4 = lane4;
    link_hold = hold;
    arm(tag, session, tmpl);
    send_fields(tag, 1);
    link_hold = 0;
    expect_frame(tag, 1, what, leave);
    expect_status(tag, ST_SENT, what);
    if (hold) begin
      checks++;
    end else if (spec_active(session)) begin
      if (leave - orders[tag].arm_edge > spec_latency_max)
        spec_latency_max = leave - orders[tag].arm_edge;
      if (last_start_edge - orders[tag].arm_edge > spec_start_max) begin
        spec_start_max = last_start_edge - orders[tag].arm_edge;
      end
      check({what, " arm to start word"}, leave - orders[tag].arm_edge, SPEC_TARGET);
    end else begin
      if (leave - orders[tag].commit_edge > cons_latency_max) begin
        cons_latency_max = leave - orders[tag].commit_edge;
      end
      if (last_start_edge - orders[tag].commit_edge > cons_start_max) begin
        cons_start_max = last_start_edge - orders[tag].commit_edge;
      end
      checks++;
      if (leave - orders[tag].commit_edge > CONS_TARGET) begin
        errors++;
        $error("%s: commit to start word %0d", what, leave - orders[tag].commit_edge);
      end
    end
    idle(4);
  endtask

  // The link is freed on a known edge, so that the start edge and every field deadline are known.
  longint release_edge = -1;

  always @(negedge clk) begin
    if (cyc == release_edge) link_hold = 0;
  end

  // Starts seen, to show that an order ended by its start decision sent nothing
  int start_count = 0;
  always @(posedge clk) begin
    if (ord_start) start_count <= start_count + 1;
  end

  // The last field of a template without a slot is due lead edges before the checksum word leaves,
  // and that word is number (50 + VLAN tag + lane shift) / 8 of the frame. A deadline that falls
  // before the start edge ends the order on the start edge, so nothing is sent.
  task automatic test_csum_deadline(input int session, input int tmpl, input int last_field,
                                    input bit lane4, input bit late, input bit abort_late = 0);
    tmpl_t t = templates[session*8+tmpl];
    int csum_word;
    int lead;
    int starts_before;
    longint start_at;
    longint accept_at;
    longint leave;
    string what;
    csum_word = (50 + (vlan_on[session] ? 4 : 0) + (lane4 ? 4 : 0)) / 8;
    lead = ((t.fld_kind[last_field] == FK_ASCII) ? 7 : 3) + (t.trl_en ? 1 : 0);
    what = $sformatf(
        "checksum deadline session %0d template %0d lane4=%0d %s%s",
        session,
        tmpl,
        lane4,
        late ? "late" : "on time",
        abort_late ? " with abort" : ""
    );
    mtx_next_lane4 = lane4;
    link_hold = 1;
    arm(0, session, tmpl);
    for (int f = 0; f < 4; f++) begin
      if (t.fld_en[f] && f != last_field) field(0, f, random_value(t, f));
    end
    release_edge = cyc + 3;
    start_at = release_edge + 2;
    accept_at = start_at + 1 + csum_word - lead + int'(late);
    starts_before = start_count;
    wait_for_edge(accept_at);
    field(0, last_field, random_value(t, last_field), !abort_late, abort_late);
    check({what, " beat edge"}, last_accept, accept_at);
    if (late && accept_at <= start_at) begin
      expect_status(0, abort_late ? ST_ABORTED : ST_LATE_MISS, what, start_at);
      if (!abort_late) expect_status(0, ST_PROTOCOL, {what, " beat on the start edge"});
      idle(12);
      check({what, " no start"}, start_count, starts_before);
      check({what, " no frame"}, captures.size(), 0);
      check({what, " no frame built"}, frames.size(), 0);
    end else begin
      expect_frame(0, !late, what, leave);
      check({what, " start edge"}, leave, start_at + 1);
      if (late) begin
        expect_status(0, ST_LATE_MISS, what, accept_at);
        expect_status(0, ST_PROTOCOL, {what, " beat after the miss"});
      end else begin
        expect_status(0, ST_SENT, what);
      end
    end
    idle(4);
  endtask

  // SHORT WINDOW
  // The engine stops the persist timer at every window update that leaves the window nonzero,
  // the same window included, so a head order still short of it must be reported again after
  // each one, and only then. A speculative order is reported at its turn, a conservative one
  // once it is committed.
  localparam int T_BARE = 4;  // 100 bytes, no late fields

  task automatic test_short_window(input int session, input bit commit_on_arm, input string what);
    longint leave;
    int tag = 2;
    int first_count = blocked_of[session];
    int expected = spec_active(session) ? 1 : 0;
    uw[session] = 50;
    arm(tag, session, T_BARE, commit_on_arm);
    idle(20);
    if (commit_on_arm) begin
      expected = 1;
    end else begin
      check({what, ": persist requests before the commit"}, blocked_of[session] - first_count, expected);
      window_update(session, 50);
      idle(20);
      ctrl(tag, 1, 0);
      idle(20);
      expected++;
    end
    check({what, ": persist requests at the first wait"}, blocked_of[session] - first_count, expected);

    window_update(session, 50);
    idle(20);
    expected++;
    check({what, ": persist request after a probe answered with the same window"},
          blocked_of[session] - first_count, expected);
    check({what, ": session of the persist request"}, blocked_session, session);

    window_update(session, 99);
    idle(20);
    expected++;
    check({what, ": persist request after a wider window still short"},
          blocked_of[session] - first_count, expected);

    idle(500);
    window_update(S_QUEUE, 40);
    idle(20);
    check({what, ": no persist request without an update of the session"},
          blocked_of[session] - first_count, expected);
    check({what, ": no start into a short window"}, captures.size(), 0);

    window_update(session, 100);
    expect_frame(tag, 1, what, leave);
    expect_status(tag, ST_SENT, what);
    check({what, ": no persist request once the window fits"}, blocked_of[session] - first_count,
          expected);
    uw[session] = 65535;
    uw[S_QUEUE] = 65535;
    idle(4);
  endtask

  // THROTTLE
  // Expected free counts follow the token rules of the specification. Only the refill case
  // lets the throttle tick change a count, so every other count is exact.
  task automatic thr_write(input int session, input int sel, input int data);
    @(negedge clk);
    thr_wr_valid = 1'b1;
    thr_wr_session = 6'(session);
    thr_wr_sel = 2'(sel);
    thr_wr_data = 16'(data);
    @(negedge clk);
    thr_wr_valid = 1'b0;
  endtask

  task automatic check_tokens(input int session, input int expected, input string what);
    @(negedge clk);
    thr_rd_session = 6'(session);
    repeat (3) @(negedge clk);
    check({what, ": free tokens"}, thr_rd_tokens, expected);
  endtask

  task automatic host_pulse(input int kind, input int session);
    @(negedge clk);
    sch_thr_take = kind == 0;
    sch_thr_take_session = 6'(session);
    sch_thr_return = kind == 1;
    sch_thr_spend = kind == 2;
    @(negedge clk);
    sch_thr_take = 1'b0;
    sch_thr_return = 1'b0;
    sch_thr_spend = 1'b0;
  endtask

  task automatic reset_session(input int session);
    @(negedge clk);
    eng_reset_stb = 1'b1;
    eng_reset_session = 6'(session);
    @(negedge clk);
    eng_reset_stb = 1'b0;
  endtask

  task automatic test_throttle();
    int credits_before;
    int tokens;
    longint leave;
    longint range_edge;

    // a bucket of three with no refill within the test
    thr_write(S_THR, THR_SEL_BURST, 3);
    thr_write(S_THR, THR_SEL_PERIOD, 16'hffff);
    thr_write(S_THR, THR_SEL_EN, 1);
    check_tokens(S_THR, 3, "throttle enabled");
    check("THR_EN read back", thr_rd_en, 1);
    check("THR_BURST read back", thr_rd_burst, 3);
    check("THR_PERIOD read back", thr_rd_period, 16'hffff);
    check("THR_HOST read back", thr_rd_host, 0);

    // three ARMs take the tokens and an ARM on the next edge finds none
    for (int tag = 0; tag < 4; tag++) arm(tag, S_THR, T_PLAIN);
    check("throttled ARMs on consecutive edges", orders[3].arm_edge - orders[0].arm_edge, 3);
    expect_status(3, ST_REJ_THROTTLED, "ARM one edge after the last token is taken",
                  orders[3].arm_edge + 1);
    check_tokens(S_THR, 0, "three open orders");
    credits_before = credits;
    arm(3, S_THR, T_PLAIN);
    expect_status(3, ST_REJ_THROTTLED, "ARM on an empty bucket");
    check("order blocks of a throttled ARM", credits, credits_before);

    // every end but SENT returns the token
    ctrl(0, 0, 1);
    expect_status(0, ST_ABORTED, "abort of a throttled order");
    check_tokens(S_THR, 1, "after an abort");
    ctrl(1, 1, 0);
    expect_status(1, ST_LATE_MISS, "throttled commit with fields missing");
    check_tokens(S_THR, 2, "after a late miss");
    field(2, 0, -1_000_001);
    expect_status(2, ST_RANGE, "range failure of a throttled order");
    check_tokens(S_THR, 3, "after a range failure");

    // A returned token reaches F on the edge after its order ends. An ARM accepted on the edge
    // of the end is checked before it and refused, and an ARM accepted on the next edge, on the
    // tag of the ended order, takes it.
    for (int tag = 0; tag < 3; tag++) arm(tag, S_THR, T_PLAIN);
    field(2, 0, -1_000_001);
    range_edge = last_accept + 1;
    arm(3, S_THR, T_PLAIN);
    check("ARM on the edge of the range failure", orders[3].arm_edge, range_edge);
    arm(2, S_THR, T_PLAIN);
    check("ARM on the tag of the failed order", orders[2].arm_edge, range_edge + 1);
    expect_status(2, ST_RANGE, "range failure beside an ARM", range_edge);
    expect_status(3, ST_REJ_THROTTLED, "ARM on the edge of a return", range_edge + 1);
    check_tokens(S_THR, 0, "returned token taken by the next ARM");
    for (int tag = 0; tag < 3; tag++) ctrl(tag, 0, 1);
    for (int tag = 0; tag < 3; tag++) expect_status(tag, ST_ABORTED, "orders of the return edge");
    check_tokens(S_THR, 3, "after the return edge case");

    // a larger bucket, loaded by enabling the throttle again
    thr_write(S_THR, THR_SEL_BURST, 4);
    check_tokens(S_THR, 3, "burst raised");
    thr_write(S_THR, THR_SEL_EN, 0);
    thr_write(S_THR, THR_SEL_EN, 1);
    check_tokens(S_THR, 4, "enabled again with no order open");

    // four orders cut by one session reset return four tokens on one edge
    for (int tag = 0; tag < 4; tag++) arm(tag, S_THR, T_PLAIN);
    check_tokens(S_THR, 0, "four open orders");
    reset_session(S_THR);
    for (int tag = 0; tag < 4; tag++) expect_status(tag, ST_SESS_RESET, "throttled session reset");
    check_tokens(S_THR, 4, "four orders cut by one session reset");

    // SENT spends the token
    arm(0, S_THR, T_PLAIN);
    send_fields(0, 1);
    expect_frame(0, 1, "throttled order sent", leave);
    expect_status(0, ST_SENT, "throttled order sent");
    check_tokens(S_THR, 3, "a sent order spends its token");

    // an ARM that ends on its check edge takes no token
    arm(1, S_THR, T_PLAIN, 0, 1);
    expect_status(1, ST_ABORTED, "throttled ARM carrying an abort");
    arm(1, S_THR, T_PLAIN, 1, 0);
    expect_status(1, ST_LATE_MISS, "throttled ARM carrying a commit");
    arm(1, S_THR, T_NONE);
    expect_status(1, ST_REJ_TEMPLATE, "throttled ARM on an invalid template");
    arm(1, S_THR, T_PLAIN);
    ctrl(1, 0, 1);
    check("abort beat on the check edge", last_accept, orders[1].arm_edge + 1);
    expect_status(1, ST_ABORTED, "abort on the check edge", orders[1].arm_edge + 1);
    check_tokens(S_THR, 3, "orders that end on their check edge");

    // a spent bucket throttles
    for (int tag = 0; tag < 3; tag++) arm(tag, S_THR, T_PLAIN);
    for (int tag = 0; tag < 3; tag++) send_fields(tag, 1);
    for (int tag = 0; tag < 3; tag++) expect_frame(tag, 1, "throttled burst", leave);
    for (int tag = 0; tag < 3; tag++) expect_status(tag, ST_SENT, "throttled burst");
    check_tokens(S_THR, 0, "burst sent");
    arm(3, S_THR, T_PLAIN);
    expect_status(3, ST_REJ_THROTTLED, "ARM after the bucket is spent");

    // a session open loads the bucket
    @(negedge clk);
    thr_open_valid = 1'b1;
    thr_open_session = 6'(S_THR);
    @(negedge clk);
    thr_open_valid = 1'b0;
    check_tokens(S_THR, 4, "session open");

    // an order opened with the throttle disabled holds no token and returns none
    thr_write(S_THR, THR_SEL_EN, 0);
    arm(0, S_THR, T_PLAIN);
    check_tokens(S_THR, 4, "ARM with the throttle disabled");
    thr_write(S_THR, THR_SEL_EN, 1);
    check_tokens(S_THR, 4, "enabled with an unmarked order open");
    arm(1, S_THR, T_PLAIN);
    check_tokens(S_THR, 3, "a marked order");
    thr_write(S_THR, THR_SEL_EN, 0);
    thr_write(S_THR, THR_SEL_EN, 1);
    check_tokens(S_THR, 3, "enabled again with one marked order open");
    ctrl(0, 0, 1);
    expect_status(0, ST_ABORTED, "abort of an unmarked order");
    check_tokens(S_THR, 3, "an unmarked order returns nothing");
    ctrl(1, 0, 1);
    expect_status(1, ST_ABORTED, "abort of a marked order");
    check_tokens(S_THR, 4, "a marked order returns its token");

    // host frames through order control's throttle ports
    thr_write(S_THR, THR_SEL_HOST, 1);
    check_tokens(S_THR, 4, "host segments throttled");
    check("THR_HOST read back", thr_rd_host, 1);
    check("host frame may be prepared", thr_host_ok[S_THR], 1);
    arm(2, S_THR, T_PLAIN);
    @(negedge clk);
    check("no host preparation on the check edge of an ARM", thr_host_ok[S_THR], 0);
    @(negedge clk);
    check("host preparation after the check edge", thr_host_ok[S_THR], 1);
    host_pulse(0, S_THR);
    check_tokens(S_THR, 2, "host frame prepared");
    host_pulse(1, S_THR);
    check_tokens(S_THR, 3, "host frame cancelled");
    host_pulse(0, S_THR);
    host_pulse(2, S_THR);
    check_tokens(S_THR, 2, "host frame started");
    for (int tag = 0; tag < 2; tag++) arm(tag, S_THR, T_PLAIN);
    check_tokens(S_THR, 0, "bucket taken by orders");
    check("no host frame on an empty bucket", thr_host_ok[S_THR], 0);
    thr_write(S_THR, THR_SEL_HOST, 0);
    check_tokens(S_THR, 0, "host segments free again");
    check("host frame of a session without THR_HOST", thr_host_ok[S_THR], 1);
    for (int tag = 0; tag < 3; tag++) ctrl(tag, 0, 1);
    for (int tag = 0; tag < 3; tag++) expect_status(tag, ST_ABORTED, "orders of the host case");
    check_tokens(S_THR, 3, "after the host case");

    // refills every tick never fill past the burst while orders hold tokens
    thr_write(S_THR, THR_SEL_BURST, 2);
    check_tokens(S_THR, 2, "burst lowered");
    thr_write(S_THR, THR_SEL_PERIOD, 1);
    for (int tag = 0; tag < 2; tag++) arm(tag, S_THR, T_PLAIN);
    idle(4 * THR_TICK);
    check_tokens(S_THR, 0, "two orders held across refills");
    arm(2, S_THR, T_PLAIN);
    expect_status(2, ST_REJ_THROTTLED, "ARM while the holds fill the burst");
    ctrl(0, 0, 1);
    expect_status(0, ST_ABORTED, "abort across refills");
    idle(4 * THR_TICK);
    check_tokens(S_THR, 1, "one order held across refills");
    send_fields(1, 1);
    expect_frame(1, 1, "order sent across refills", leave);
    expect_status(1, ST_SENT, "order sent across refills");
    idle(4 * THR_TICK);
    check_tokens(S_THR, 2, "refilled after the spend");
    thr_write(S_THR, THR_SEL_EN, 0);

    // arm to start unchanged on a throttled speculative session, and a frame aborted on the
    // wire returns its token
    thr_write(S_THR_SPEC, THR_SEL_BURST, 8);
    thr_write(S_THR_SPEC, THR_SEL_PERIOD, 16'hffff);
    thr_write(S_THR_SPEC, THR_SEL_EN, 1);
    for (int lane = 0; lane < 2; lane++) begin
      test_basic(S_THR_SPEC, T_SLOT, lane, "throttled speculative");
      test_basic(S_THR_SPEC, T_PLAIN, lane, "throttled plain");
    end
    check_tokens(S_THR_SPEC, 4, "four throttled orders sent");
    arm(2, S_THR_SPEC, T_SLOT);
    field(2, 0, 9);
    idle(3);
    ctrl(2, 0, 1);
    if (SPEC_EN != 0) expect_frame(2, 0, "throttled abort on the wire", leave);
    expect_status(2, ST_ABORTED, "throttled abort on the wire");
    check_tokens(S_THR_SPEC, 4, "a frame aborted on the wire returns its token");
    thr_write(S_THR_SPEC, THR_SEL_EN, 0);
    idle(4);
  endtask

  // EVENT QUEUE HOLDS
  // The instrumentation holds the event queue for at most one cycle in any two.
  bit evt_hold_on = 0;
  int evt_holds_met = 0;
  always @(negedge clk) begin
    ins_evt_hold = evt_hold_on && !ins_evt_hold && $urandom_range(1) == 1;
  end
  always @(posedge clk) begin
    if (ins_evt_hold && ord_evt_valid) evt_holds_met++;
  end

  // EVENT FLOOD
  // Every beat of the burst ends its order at once, and most give two events, so the event queue
  // fills faster than it drains and only the ready rule keeps it from overflowing.
  int evt_count_max;
  int ready_held;

  always @(posedge clk) begin
    if (rst) begin
      evt_count_max = 0;
      ready_held = 0;
    end else begin
      if (u_ord.evt_count > evt_count_max) evt_count_max = u_ord.evt_count;
      if (s_strat_valid && !s_strat_ready) ready_held++;
    end
  end

  function automatic int count_status(input int code);
    int count = 0;
    foreach (status_log[k]) if (status_log[k].code == code) count++;
    return count;
  endfunction

  task automatic test_event_flood(input int rounds);
    int opens_before;
    int arms_before;
    int statuses_before;
    int commits_before;
    int late_before;
    int beats;
    opens_before = open_pulses;
    arms_before = arm_events;
    statuses_before = status_log.size();
    commits_before = commit_events;
    late_before = count_status(ST_LATE_MISS);
    beats = 0;
    evt_count_max = 0;
    ready_held = 0;
    for (int n = 0; n < rounds; n++) begin
      for (int tag = 0; tag < 4; tag++) begin
        case ((n + tag) % 4)
          0: begin
            // abort on the ARM, then an ARM on the same tag that finds it busy or just freed
            arm(tag, S_CONS, T_PLAIN, 0, 1);
            arm(tag, S_CONS, T_PLAIN, 0, 1);
            beats += 2;
          end
          1: begin
            arm(tag, S_SPEC, T_NONE);
            beats++;
          end
          2: begin
            arm(tag, S_CONS, T_PLAIN, 1, 0);
            beats++;
          end
          default: begin
            field(tag, 0, 0, 0, 1);
            beats++;
          end
        endcase
      end
    end
    idle(40);
    check("one status per flood beat", status_log.size() - statuses_before, beats);
    check("one arm event per opened order", arm_events - arms_before, open_pulses - opens_before);
    // The only commits ride on ARMs of a template with fields, which end LATE_MISS when accepted.
    check("one commit event per accepted ARM with a commit", commit_events - commits_before,
          count_status(ST_LATE_MISS) - late_before);
    if (ready_held == 0 || evt_count_max <= 8) begin
      errors++;
      $error("event flood did not reach the ready limit (queue peak %0d, %0d cycles held)",
             evt_count_max, ready_held);
    end
    $display("event flood: %0d beats, event queue peak %0d of 16, ready held low %0d cycles",
             beats, evt_count_max, ready_held);
    if (reject_times_checked == 0) begin
      errors++;
      $error("no rejected ARM had its arm time checked");
    end
    statuses.delete();
    check_event_log();
  endtask

  // The last field is solved for a segment sum of 0xFFFF on a frame built in advance.
  task automatic test_ffff(input int attempt_limit);
    tmpl_t t = templates[S_SPEC*8+T_PLAIN];
    longint leave;
    longint values[4];
    longint unsigned total;
    bit [15:0] need;
    int pay;
    mtx_next_lane4 = 0;
    link_hold = 1;
    arm(0, S_SPEC, T_PLAIN);
    preset_frame = build_frame(0, S_SPEC, T_PLAIN, 0);
    preset_pending = 1;
    pay = preset_frame.payload_pos;
    for (int attempt = 0; attempt < attempt_limit; attempt++) begin
      byte unsigned wbytes[512];
      for (int i = 0; i < 512; i++) wbytes[i] = preset_frame.wbytes[i];
      for (int f = 0; f < 3; f++) begin
        values[f] = random_value(t, f);
        for (int k = 0; k < t.fld_width[f]; k++) begin
          wbytes[pay+t.fld_off[f]+k] = field_byte(t, f, values[f], k);
        end
      end
      wbytes[pay+t.fld_off[3]] = 0;
      wbytes[pay+t.fld_off[3]+1] = 0;
      total = preset_frame.pseudo;
      for (int i = preset_frame.seg_start; i < preset_frame.frame_len; i++) begin
        int wi = preset_frame.shift + i;
        byte unsigned value = (wi == preset_frame.csum_pos || wi == preset_frame.csum_pos + 1) ?
            8'd0 : wbytes[wi];
        total += (((i - preset_frame.seg_start) % 2) == 0) ? (longint'(value) << 8) : longint'(value);
      end
      need = 16'hffff - fold(total);
      if (need != 16'h8000) break;
    end
    values[3] = longint'($signed(need));
    for (int f = 0; f < 4; f++) field(0, f, values[f], f == 3);
    link_hold = 0;
    expect_frame(0, 1, "checksum 0xFFFF", leave);
    expect_status(0, ST_SENT, "checksum 0xFFFF");
    check("checksum field of a 0xFFFF sum", last_csum, 16'h0000);
    idle(4);
  endtask

  initial begin
    longint leave;
    longint s_edge;
    longint word;
    tmpl_t t;
    int ready_low;

    rst = 1'b1;
    s_strat_valid = 1'b0;
    s_strat_op = 2'd0;
    s_strat_tag = 2'd0;
    s_strat_session = 6'd0;
    s_strat_template = 3'd0;
    s_strat_field = 2'd0;
    s_strat_value = 64'd0;
    s_strat_commit = 1'b0;
    s_strat_abort = 1'b0;
    reg_req = 1'b0;
    reg_we = 1'b0;
    reg_addr = 20'd0;
    reg_wdata = 32'd0;
    reg_wstrb = 4'd0;
    reg_sel_template = 1'b0;
    bld_tpl_rd_en = 1'b0;
    bld_tpl_rd_addr = 12'd0;
    eng_sendable = 64'hffff_ffff_ffff_ffef;  // session 4 closed
    eng_data_ok = eng_sendable;
    stb_spec_mode = 64'h0000_0000_0000_02aa;  // sessions 1, 3, 5, 7 and 9 speculative
    eng_reset_stb = 1'b0;
    eng_reset_session = 6'd0;
    mtx_next_lane4 = 1'b0;
    credits = INITIAL_CREDITS;
    bld_valid = 1'b0;
    bld_data = 64'd0;
    bld_first = 1'b0;
    bld_last = 1'b0;
    bld_order = 1'b0;
    bld_tag = 2'd0;
    bld_payload_pos = 7'd0;
    bld_csum_pos = 7'd0;
    bld_tcp_sum = 16'd0;
    thr_wr_valid = 1'b0;
    thr_wr_session = 6'd0;
    thr_wr_sel = 2'd0;
    thr_wr_data = 16'd0;
    thr_open_valid = 1'b0;
    thr_open_session = 6'd0;
    thr_rd_session = 6'd0;
    rtb_host_pending = 64'd0;
    rtb_host_behind = 64'd0;
    sch_thr_take = 1'b0;
    sch_thr_take_session = 6'd0;
    sch_thr_return = 1'b0;
    sch_thr_spend = 1'b0;
    sch_host_served = 64'd0;
    ins_evt_hold = 1'b0;
    for (int s = 0; s < 64; s++) begin
      uw[s] = 65535;
      vlan_on[s] = (s == S_CONS || s == S_VLAN);
      ts_on[s] = (s == S_SPEC || s == S_CONS);
    end
    uw[S_WAIT] = 0;
    repeat (4) @(negedge clk);
    check("ready low in reset", s_strat_ready, 0);
    check("usable-window index known in reset", $isunknown(ord_uw_session), 0);
    rst = 1'b0;
    evt_hold_on = 1;

    load_all_templates();

    // SENT, BOTH MODES, BOTH LANES
    for (int lane = 0; lane < 2; lane++) begin
      test_basic(S_SPEC, T_PLAIN, lane, "speculative plain");
      test_basic(S_CONS, T_PLAIN, lane, "conservative plain");
      test_basic(S_SPEC, T_FIX, lane, "speculative FIX");
      test_basic(S_CONS, T_FIX, lane, "conservative FIX");
      test_basic(S_SPEC, T_SLOT, lane, "speculative slot");
      test_basic(S_CONS, T_SLOT, lane, "conservative slot");
    end

    // REJECTIONS
    arm(1, S_CONS, T_PLAIN);
    arm(1, S_CONS, T_PLAIN);
    expect_status(1, ST_REJ_TAG, "ARM on a busy tag");
    ctrl(1, 0, 1);
    expect_status(1, ST_ABORTED, "abort of a waiting order");
    arm(2, S_CLOSED, T_PLAIN);
    expect_status(2, ST_REJ_SESSION, "ARM on a closed session");
    arm(2, S_SPEC, T_NONE);
    expect_status(2, ST_REJ_TEMPLATE, "ARM on an invalid template");
    credits = 0;
    arm(3, S_SPEC, T_PLAIN);
    expect_status(3, ST_REJ_BLOCKS, "ARM without blocks");
    idle(2);
    credits = INITIAL_CREDITS;
    arm(1, S_WAIT, T_PLAIN);
    send_fields(1, 1);
    idle(4);
    arm(2, S_WAIT, T_PLAIN);
    expect_status(2, ST_REJ_WAITING, "second ARM on a window-blocked session");
    check("persist requests of a window-blocked order", blocked_count, 1);
    check("session of the persist request", blocked_session, S_WAIT);
    uw[S_WAIT] = 65535;
    expect_frame(1, 1, "fallback to conservative", leave);
    expect_status(1, ST_SENT, "fallback to conservative");
    uw[S_WAIT] = 0;

    // SHORT WINDOW, EVERY MODE
    t = empty_template(100);
    load_template(S_SPEC, T_BARE, t);
    load_template(S_CONS, T_BARE, t);
    test_short_window(S_CONS, 1, "conservative, commit on the ARM");
    test_short_window(S_SPEC, 1, "speculative, commit on the ARM");
    test_short_window(S_CONS, 0, "conservative, committed late");
    test_short_window(S_SPEC, 0, "speculative, not committed at the update");

    // PROTOCOL ERRORS
    field(3, 0, 5);
    expect_status(3, ST_PROTOCOL, "FIELD without an order");
    ctrl(3, 1, 0);
    expect_status(3, ST_PROTOCOL, "CTRL without an order");
    arm(0, S_CONS, T_SLOT);
    field(0, 3, 1);
    expect_status(0, ST_PROTOCOL, "FIELD for an index the template lacks");
    field(0, 0, 7);
    field(0, 0, 8);
    expect_status(0, ST_PROTOCOL, "second FIELD for one index");
    ctrl(0, 0, 1);
    expect_status(0, ST_ABORTED, "abort after protocol errors");

    // COMMIT WITH A FIELD MISSING, ABORT WITH COMMIT
    arm(0, S_CONS, T_PLAIN);
    field(0, 0, 1);
    ctrl(0, 1, 0);
    expect_status(0, ST_LATE_MISS, "commit with fields missing");
    arm(0, S_SPEC, T_SLOT);
    field(0, 0, 1);
    field(0, 1, 1, 1, 1);
    expect_status(0, ST_ABORTED, "abort and commit on one beat");
    while (captures.size() > 0) begin
      void'(captures.pop_front());
      void'(frames.pop_front());
    end
    arm(1, S_CONS, T_SLOT, 1, 1);
    expect_status(1, ST_ABORTED, "ARM with abort and commit");

    // OUT OF RANGE WITH COMMIT ON THE SAME BEAT
    arm(0, S_CONS, T_PLAIN);
    field(0, 0, 1);
    field(0, 2, 3);
    field(0, 3, 4);
    field(0, 1, 10_000_000, 1);
    expect_status(0, ST_RANGE, "ASCII out of range with commit, conservative");
    arm(0, S_CONS, T_PLAIN);
    field(0, 1, 1);
    field(0, 2, 3);
    field(0, 3, 4);
    field(0, 0, -1_000_001, 1);
    expect_status(0, ST_RANGE, "binary out of range with commit, conservative");

    // STRATEGY ABORT ON THE EDGE OF A RANGE FAILURE
    arm(0, S_CONS, T_PLAIN);
    field(0, 1, 1);
    field(0, 2, 3);
    field(0, 3, 4);
    field(0, 0, -1_000_001);
    ctrl(0, 0, 1);
    expect_status(0, ST_ABORTED, "abort on the edge of a range failure");
    check("no frame for a range abort", frames.size(), 0);
    arm(0, S_SPEC, T_SLOT);
    field(0, 0, 1);
    field(0, 1, -100_000_000, 1);
    if (SPEC_EN != 0) expect_frame(0, 0, "ASCII out of range on the wire", leave);
    expect_status(0, ST_RANGE, "ASCII out of range with commit, speculative");
    arm(0, S_SPEC, T_SLOT);
    field(0, 1, 5);
    field(0, 0, 64'h4000_0000_0000_0000, 1);
    if (SPEC_EN != 0) expect_frame(0, 0, "binary out of range on the wire", leave);
    expect_status(0, ST_RANGE, "binary out of range with commit, speculative");
    check("no frame left over", frames.size(), 0);

    // RANGE FAILURE ON THE EDGE OF THE SPECULATIVE START
    arm(0, S_SPEC, T_SLOT);
    field(0, 0, 64'h4000_0000_0000_0000);
    expect_status(0, ST_RANGE, "binary out of range on the edge after the ARM");
    idle(40);
    check("no frame for a range failure at the start", frames.size(), 0);

    // STRATEGY ABORT ON THE WIRE, ABORT AFTER THE DECISION
    arm(2, S_SPEC, T_SLOT);
    field(2, 0, 9);
    idle(3);
    ctrl(2, 0, 1);
    if (SPEC_EN != 0) expect_frame(2, 0, "abort on the wire", leave);
    expect_status(2, ST_ABORTED, "abort on the wire");
    test_basic(S_SPEC, T_PLAIN, 0, "order before a late abort");
    ctrl(0, 0, 1);
    expect_status(0, ST_PROTOCOL, "abort after the decision");

    // SESSION RESET OF A FRAME ON THE WIRE
    arm(3, S_SPEC, T_SLOT);
    field(3, 0, 2);
    idle(2);
    @(negedge clk);
    eng_reset_stb = 1'b1;
    eng_reset_session = S_SPEC;
    @(negedge clk);
    eng_reset_stb = 1'b0;
    if (SPEC_EN != 0) expect_frame(3, 0, "session reset on the wire", leave);
    expect_status(3, ST_SESS_RESET, "session reset on the wire");

    // FOUR ORDERS QUEUED, RESET AND A REJECTION ON ONE EDGE
    for (int tag = 0; tag < 4; tag++) arm(tag, S_QUEUE, T_PLAIN);
    idle(2);
    fork
      begin
        @(negedge clk);
        eng_reset_stb = 1'b1;
        eng_reset_session = S_QUEUE;
        @(negedge clk);
        eng_reset_stb = 1'b0;
      end
      begin
        @(negedge clk);
        s_strat_valid = 1'b1;
        s_strat_op = 2'(OP_ARM);
        s_strat_tag = 2'd2;
        s_strat_session = S_SPEC;
        s_strat_template = T_PLAIN;
        s_strat_commit = 1'b0;
        s_strat_abort = 1'b0;
        @(posedge clk);
        check("ready before the burst", s_strat_ready, 1);
        s_strat_valid <= 1'b0;
      end
    join
    ready_low = 0;
    repeat (8) begin
      @(negedge clk);
      if (!s_strat_ready) ready_low++;
    end
    checks++;
    if (ready_low == 0) begin
      errors++;
      $error("ready never fell with five statuses queued");
    end
    expect_status(2, ST_SESS_RESET, "reset of queued order");
    for (int tag = 0; tag < 4; tag++) begin
      expect_status(tag, (tag == 2) ? ST_REJ_TAG : ST_SESS_RESET, "reset with a rejection");
    end

    // LATE FIELDS ON THE DEADLINE EDGE AND ONE EDGE LATE, EVERY LANE, BOTH START LANES
    for (int lane4 = 0; lane4 < (SPEC_EN != 0 ? 2 : 0); lane4++) begin
      for (int k = 0; k < 8; k++) begin
        for (int kind = 0; kind < 2; kind++) begin
          for (int late = 0; late < 2; late++) begin
            int pos;
            int w_bin;
            int w_asc;
            string what;
            t = templates[S_LANES*8+k];
            what = $sformatf(
                "deadline lane4=%0d offset=%0d %s %s",
                lane4,
                40 + k,
                kind ? "ASCII" : "binary",
                late ? "late" : "on time"
            );
            mtx_next_lane4 = lane4;
            pos = (lane4 ? 4 : 0) + 54;
            w_bin = (pos + t.fld_off[0]) / 8;
            w_asc = (pos + t.fld_off[1]) / 8;
            arm(0, S_LANES, k);
            s_edge = orders[0].arm_edge + 2;
            if (kind == 0) begin
              field(0, 1, 42);
              wait_for_edge(s_edge + w_bin + late);
              field(0, 0, 17, 1);
            end else begin
              field(0, 0, 17);
              wait_for_edge(s_edge + w_asc - 4 + late);
              field(0, 1, 42, 1);
            end
            expect_frame(0, !late, what, leave);
            check({what, " start edge"}, leave, s_edge + 1);
            if (late) begin
              expect_status(0, ST_LATE_MISS, what);
              // a late beat lands on the edge of the miss, when the tag is already free
              expect_status(0, ST_PROTOCOL, {what, " beat after the miss"});
            end else begin
              expect_status(0, ST_SENT, what);
            end
            idle(4);
          end
        end
      end
    end

    // COMMIT ON THE DECISION EDGE AND ONE EDGE LATE
    for (int late = 0; late < (SPEC_EN != 0 ? 2 : 0); late++) begin
      int words;
      string what;
      what = late ? "commit one edge late" : "commit on the decision edge";
      mtx_next_lane4 = 0;
      t = templates[S_SPEC*8+T_SLOT];
      arm(0, S_SPEC, T_SLOT);
      s_edge = orders[0].arm_edge + 2;
      field(0, 0, 3);
      field(0, 1, 4);
      words = (14 + 20 + 32 + t.len + 7) / 8;
      wait_for_edge(s_edge + words + late);
      ctrl(0, 1, 0);
      expect_frame(0, !late, what, leave);
      if (late) begin
        expect_status(0, ST_LATE_MISS, what);
        expect_status(0, ST_PROTOCOL, {what, " commit after the miss"});
      end else begin
        expect_status(0, ST_SENT, what);
      end
      idle(4);
    end

    // LAST FIELD FOR THE HEADER CHECKSUM, ON ITS DEADLINE EDGE AND ONE EDGE LATE
    // Both start lanes, with and without the VLAN tag. The ASCII field of a FIX template is due
    // before the start edge unless the tag and a lane-4 start put the checksum in word 7.
    if (SPEC_EN != 0) begin
      foreach (deadline_sessions[n]) begin
        for (int lane4 = 0; lane4 < 2; lane4++) begin
          for (int late = 0; late < 2; late++) begin
            test_csum_deadline(deadline_sessions[n], T_PLAIN, 3, lane4, late);
            test_csum_deadline(deadline_sessions[n], T_PLAIN, 1, lane4, late);
            test_csum_deadline(deadline_sessions[n], T_FIX, 1, lane4, late);
            test_csum_deadline(deadline_sessions[n], T_FIX_BIN, 0, lane4, late);
          end
        end
      end
      test_csum_deadline(S_SPEC, T_FIX, 1, 0, 1, 1);
      test_csum_deadline(S_VLAN, T_FIX, 1, 0, 1, 1);
    end

    // FOUR OPEN ORDERS, ONE SESSION AND TWO, LEAVING IN ARM ORDER
    for (int round = 0; round < 10; round++) begin
      mtx_next_lane4 = round % 2;
      for (int tag = 0; tag < 4; tag++) begin
        arm(tag, (round >= 5 && tag % 2 == 1) ? S_CONS : S_SPEC, T_SLOT);
        send_fields(tag, 1);
      end
      for (int tag = 0; tag < 4; tag++) begin
        expect_frame(tag, 1, $sformatf("four open orders, round %0d", round), leave);
      end
      for (int tag = 0; tag < 4; tag++) expect_status(tag, ST_SENT, "four open orders");
      idle(4);
    end

    // MESSAGE-RATE THROTTLE
    test_throttle();

    // CHECKSUM THAT SUMS TO 0xFFFF
    test_ffff(50);

    // TEMPLATE WRITE DURING AN OPEN ORDER
    arm(1, S_CONS, T_PLAIN);
    idle(2);
    reg_write(OFF_SELECT, S_CONS * 8 + T_PLAIN, 0);
    reg_write(OFF_PAYLOAD, 32'h0, 1);
    reg_write(OFF_CMD, 1, 1);
    reg_write(OFF_CMD, 2, 1);
    ctrl(1, 0, 1);
    expect_status(1, ST_ABORTED, "abort after refused template writes");
    t = templates[S_CONS*8+T_PLAIN];
    load_template(S_CONS, T_PLAIN, t);

    // RANDOM CAMPAIGN
    for (int n = 0; n < CAMPAIGN_ORDERS; n++) begin
      int session;
      int tmpl;
      session = $urandom_range(1) ? S_SPEC : S_CONS;
      tmpl = $urandom_range(2);
      test_basic(session, tmpl, $urandom_range(1), "campaign", $urandom_range(3));
    end

    // EVENT FLOOD ON ALL FOUR TAGS
    check_event_log();
    test_event_flood(50);

    // RESET IN MID-TRAFFIC, ARM IN THE FIRST CYCLE AFTER
    arm(1, S_SPEC, T_PLAIN);
    idle(3);
    rst = 1'b1;
    @(negedge clk);
    check("ready low in reset", s_strat_ready, 0);
    check("no start in reset", ord_start, 0);
    check_event_log();
    captures.delete();
    frames.delete();
    statuses.delete();
    credits = INITIAL_CREDITS;
    // an ARM on the first edge after reset, refused because templates do not survive the reset
    @(negedge clk);
    rst = 1'b0;
    s_strat_valid = 1'b1;
    s_strat_op = 2'(OP_ARM);
    s_strat_tag = 2'd0;
    s_strat_session = S_SPEC;
    s_strat_template = T_PLAIN;
    s_strat_commit = 1'b0;
    s_strat_abort = 1'b0;
    @(posedge clk);
    check("ready on the first edge after reset", s_strat_ready, 1);
    s_strat_valid <= 1'b0;
    orders[0].session = S_SPEC;
    orders[0].tmpl = T_PLAIN;
    expect_status(0, ST_REJ_TEMPLATE, "ARM right after reset");

    // FIELD and CTRL on tags unused since reset carry order id 0
    beat(OP_FIELD, 3, S_SPEC, 0, 1, 9, 0, 0);
    expect_status(3, ST_PROTOCOL, "FIELD on a tag unused since reset", -1, 0);
    beat(OP_CTRL, 2, S_SPEC, 0, 0, 0, 1, 0);
    expect_status(2, ST_PROTOCOL, "commit on a tag unused since reset", -1, 0);
    beat(OP_CTRL, 1, S_SPEC, 0, 0, 0, 0, 1);
    expect_status(1, ST_PROTOCOL, "abort on a tag unused since reset", -1, 0);
    t = templates[S_SPEC*8+T_SLOT];
    load_template(S_SPEC, T_SLOT, t);
    test_basic(S_SPEC, T_SLOT, 0, "order after reset");

    idle(20);
    check_event_log();
    check("status queue drained", statuses.size(), 0);
    check("credits returned", credits, INITIAL_CREDITS);
    if (SPEC_EN != 0) begin
      $display("measured arm to ord_start (speculative, idle link): %0d edges, target 2",
               spec_start_max);
      $display("measured arm to start word (speculative, idle link): %0d cycles, target %0d",
               spec_latency_max, SPEC_TARGET);
    end
    $display("measured commit to ord_start (conservative, idle link): %0d edges", cons_start_max);
    $display("measured commit to start word (conservative, idle link): %0d cycles, target %0d",
             cons_latency_max, CONS_TARGET);
    checks++;
    if (evt_holds_met == 0) begin
      errors++;
      $error("the event queue was never held with an event to present");
    end
    $display("event queue held with an event presented: %0d cycles", evt_holds_met);
    $display("PASS tb_mst_order_path checks=%0d", checks);
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $finish;
  end

endmodule

// The same test on the build without the speculative path.
module tb_mst_order_path_nospec;

  tb_mst_order_path #(.SPEC_EN(0)) u_tb ();

endmodule
