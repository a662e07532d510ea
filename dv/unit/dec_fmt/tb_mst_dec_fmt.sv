// Unit test of the decimal formatter against a string-based formatter.
`timescale 1ns / 1ps

module tb_mst_dec_fmt;

  localparam longint LIMIT = 64'd1_000_000_000_000_000;  // 10^15
  localparam integer LATENCY = 4;
  localparam integer WATCHDOG_CYCLES = 500_000;

  logic         clk = 1'b0;
  logic         rst;
  logic         in_valid;
  logic [ 63:0] in_value;
  logic [  4:0] in_width;
  logic [  3:0] in_scale;
  logic [  1:0] in_tag;
  logic [  1:0] in_field;
  wire          out_valid;
  wire  [159:0] out_text;
  wire  [  1:0] out_tag;
  wire  [  1:0] out_field;
  wire  [  7:0] out_bytesum;

  always #1.28 clk = ~clk;

  mst_dec_fmt u_dut (
      .clk        (clk),
      .rst        (rst),
      .in_valid   (in_valid),
      .in_value   (in_value),
      .in_width   (in_width),
      .in_scale   (in_scale),
      .in_tag     (in_tag),
      .in_field   (in_field),
      .out_valid  (out_valid),
      .out_text   (out_text),
      .out_tag    (out_tag),
      .out_field  (out_field),
      .out_bytesum(out_bytesum)
  );

  integer checks = 0;
  integer errors = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // REFERENCE FORMATTER
  function automatic string ref_format(input longint value, input int width, input int scale);
    string digits;
    string text;
    int digit_chars;
    longint magnitude;
    magnitude = (value < 0) ? -value : value;
    digits = $sformatf("%0d", magnitude);
    digit_chars = width - ((scale > 0) ? 1 : 0);
    while (digits.len() < digit_chars) digits = {"0", digits};
    if (scale > 0)
      text = {
        digits.substr(0, digits.len() - scale - 1),
        ".",
        digits.substr(digits.len() - scale, digits.len() - 1)
      };
    else text = digits;
    if (value < 0) text[0] = "-";
    return text;
  endfunction

  // SCOREBOARD
  typedef struct {
    string text;
    logic [1:0] tag;
    logic [1:0] field;
    longint due;
    longint value;
    int width;
    int scale;
  } expect_t;

  expect_t expected[$];

  always @(posedge clk) begin
    if (!rst && out_valid) begin
      if (expected.size() == 0) begin
        errors++;
        $error("result with nothing outstanding");
      end else begin
        expect_t e;
        logic [159:0] want;
        logic [7:0] sum;
        e = expected.pop_front();
        want = '0;
        sum = 8'd0;
        for (int k = 0; k < e.text.len(); k++) begin
          want[k*8+:8] = e.text[k];
          sum += e.text[k];
        end
        checks++;
        if (out_text !== want || out_bytesum !== sum || out_tag !== e.tag ||
            out_field !== e.field || cycle != e.due) begin
          errors++;
          if (errors < 20)
            $error(
                "value %0d width %0d scale %0d: expected \"%s\" sum %h, got %s sum %h tag %0d/%0d cycle %0d/%0d",
                e.value,
                e.width,
                e.scale,
                e.text,
                sum,
                show(
                    out_text
                ),
                out_bytesum,
                out_tag,
                e.tag,
                cycle,
                e.due
            );
        end
      end
    end
  end

  function automatic string show(input logic [159:0] text);
    string s;
    s = "";
    for (int k = 0; k < 20; k++) s = {s, (text[k*8+:8] == 0) ? "_" : string'(text[k*8+:8])};
    return s;
  endfunction

  // DRIVER
  task automatic idle();
    in_valid = 1'b0;
    in_value = {$urandom(), $urandom()};
    in_width = $urandom();
    in_scale = $urandom();
    in_tag   = $urandom();
    in_field = $urandom();
  endtask

  task automatic send(input longint value, input int width, input int scale);
    expect_t e;
    @(negedge clk);
    in_valid = 1'b1;
    in_value = value;
    in_width = width;
    in_scale = scale;
    in_tag   = $urandom();
    in_field = $urandom();
    e.text   = ref_format(value, width, scale);
    e.tag    = in_tag;
    e.field  = in_field;
    e.due    = cycle + LATENCY;
    e.value  = value;
    e.width  = width;
    e.scale  = scale;
    expected.push_back(e);
    if ($urandom_range(0, 3) == 0) begin
      @(negedge clk);
      idle();
    end
  endtask

  // Largest magnitude that fits the field with its sign and point.
  function automatic longint field_limit(input int width, input int scale, input bit negative);
    int digit_chars;
    longint limit;
    digit_chars = width - ((scale > 0) ? 1 : 0) - (negative ? 1 : 0);
    limit = 1;
    for (int k = 0; k < digit_chars && limit < LIMIT; k++) limit *= 10;
    return (limit > LIMIT) ? LIMIT : limit;
  endfunction

  function automatic longint random_below(input longint limit);
    longint value;
    int digits;
    digits = $urandom_range(1, 16);
    value  = {$urandom(), $urandom()} & 64'h7fff_ffff_ffff_ffff;
    for (int k = 0; k < digits; k++) value = value / 10;
    return (limit <= 1) ? 0 : value % limit;
  endfunction

  task automatic send_random(input int width, input int scale);
    bit negative;
    longint limit;
    negative = (width - ((scale > 0) ? 1 : 0) >= 2) && $urandom_range(0, 1);
    limit = field_limit(width, scale, negative);
    case ($urandom_range(
        0, 5
    ))
      0: send(0, width, scale);
      1: send(negative ? -(limit - 1) : (limit - 1), width, scale);
      2: send(negative ? -1 : 1, width, scale);
      default: send(negative ? -random_below(limit) : random_below(limit), width, scale);
    endcase
  endtask

  // SEQUENCE
  initial begin
    rst = 1'b1;
    idle();
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // The reference itself on the worked examples.
    if (ref_format(
            12345, 8, 2
        ) != "00123.45" || ref_format(
            -12345, 8, 2
        ) != "-0123.45" || ref_format(
            42, 5, 0
        ) != "00042")
      $fatal(1, "reference formatter disagrees with the worked examples");

    // A conversion in the first cycle after reset, then the named corners.
    send(12345, 8, 2);
    send(-12345, 8, 2);
    send(42, 5, 0);
    send(0, 1, 0);
    send(9, 1, 0);
    send(LIMIT - 1, 20, 0);
    send(-(LIMIT - 1), 20, 0);
    send(LIMIT - 1, 16, 0);
    send(-(LIMIT - 1), 17, 1);
    send(LIMIT - 1, 20, 15);
    send(-(LIMIT - 1), 20, 15);
    send(-1, 20, 15);
    send(1, 2, 1);
    send(-5, 2, 0);

    // Every width and scale. A point needs a digit in front of it, so scale stays below width - 1.
    for (int width = 1; width <= 20; width++) begin
      for (int scale = 0; scale <= 15 && (scale == 0 || scale < width - 1); scale++) begin
        repeat (12) send_random(width, scale);
      end
    end

    // Powers of ten and their neighbours.
    for (longint p = 1; p < LIMIT; p *= 10) begin
      send(p, 20, 0);
      send(p - 1, 20, 3);
      send(-p, 19, 0);
      send(-(p + 1), 20, 15);
    end

    // Random traffic with a reset inside it.
    for (int k = 0; k < 200000; k++) begin
      int width;
      width = $urandom_range(1, 20);
      send_random(width, (width > 2 && $urandom_range(0, 1)) ? $urandom_range(
                  1, (width > 17) ? 15 : width - 2) : 0);
      if (k == 100000) begin
        @(negedge clk);
        rst = 1'b1;
        expected.delete();
        idle();
        @(negedge clk);
        rst = 1'b0;
      end
    end
    @(negedge clk);
    idle();
    repeat (LATENCY + 2) @(negedge clk);
    if (expected.size() != 0) begin
      errors++;
      $error("%0d results missing", expected.size());
    end

    if (errors != 0) $fatal(1, "FAIL tb_mst_dec_fmt: %0d errors in %0d checks", errors, checks);
    $display("PASS tb_mst_dec_fmt: %0d checks", checks);
    $finish;
  end

endmodule
