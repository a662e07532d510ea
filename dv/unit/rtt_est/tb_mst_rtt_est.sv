// Bit-exact check of the RTT estimator against a fixed-point reference.
module tb_mst_rtt_est;

  localparam integer TAGS = 8;
  localparam integer SAMPLES = 20000;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1.28 clk = ~clk;

  reg         in_valid;
  reg  [ 5:0] in_tag;
  reg         in_first;
  reg  [27:0] in_sample;
  reg  [30:0] in_srtt;
  reg  [30:0] in_rttvar;
  reg  [31:0] cfg_rto_min;
  reg  [31:0] cfg_rto_max;
  wire        out_srtt_valid;
  wire [ 5:0] out_srtt_tag;
  wire [30:0] out_srtt;
  wire [30:0] out_rttvar;
  wire        out_rto_valid;
  wire [ 5:0] out_rto_tag;
  wire [31:0] out_rto;

  mst_rtt_est dut (
      .clk           (clk),
      .rst           (rst),
      .in_valid      (in_valid),
      .in_tag        (in_tag),
      .in_first      (in_first),
      .in_sample     (in_sample),
      .in_srtt       (in_srtt),
      .in_rttvar     (in_rttvar),
      .cfg_rto_min   (cfg_rto_min),
      .cfg_rto_max   (cfg_rto_max),
      .out_srtt_valid(out_srtt_valid),
      .out_srtt_tag  (out_srtt_tag),
      .out_srtt      (out_srtt),
      .out_rttvar    (out_rttvar),
      .out_rto_valid (out_rto_valid),
      .out_rto_tag   (out_rto_tag),
      .out_rto       (out_rto)
  );

  // REFERENCE STATE
  longint ref_srtt   [TAGS];
  longint ref_rttvar [TAGS];
  bit     ref_first  [TAGS];
  longint exp_srtt   [   $];
  longint exp_rttvar [   $];
  longint exp_rto    [   $];
  int     exp_tag    [   $];
  int     exp_rto_tag[   $];
  int     checks = 0;
  int     errors = 0;
  int     cycles = 0;

  // RFC 6298 with SRTT in eighths and RTTVAR in quarters of a tick
  task automatic reference(input int tag, input longint sample);
    longint err;
    longint rto;
    longint var4;
    if (ref_first[tag]) begin
      ref_srtt[tag]   = sample * 8;
      ref_rttvar[tag] = sample * 2;
      ref_first[tag]  = 0;
    end else begin
      err = ref_srtt[tag] - sample * 8;
      if (err < 0) err = -err;
      ref_rttvar[tag] = ref_rttvar[tag] - ref_rttvar[tag] / 4 + err / 8;
      ref_srtt[tag]   = ref_srtt[tag] - ref_srtt[tag] / 8 + sample;
    end
    var4 = (ref_rttvar[tag] < 1) ? 1 : ref_rttvar[tag];
    rto  = ref_srtt[tag] / 8 + var4;
    if (rto > cfg_rto_max) rto = cfg_rto_max;
    if (rto < cfg_rto_min) rto = cfg_rto_min;
    exp_tag.push_back(tag);
    exp_srtt.push_back(ref_srtt[tag]);
    exp_rttvar.push_back(ref_rttvar[tag]);
    exp_rto_tag.push_back(tag);
    exp_rto.push_back(rto);
  endtask

  // DESIGN-SIDE STATE ARRAYS
  reg [30:0] dut_srtt  [TAGS];
  reg [30:0] dut_rttvar[TAGS];
  bit        dut_first [TAGS];

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 200000) $fatal(1, "watchdog: rtt_est test did not finish");
    if (!rst && out_srtt_valid) begin
      dut_srtt[out_srtt_tag]   <= out_srtt;
      dut_rttvar[out_srtt_tag] <= out_rttvar;
      checks = checks + 1;
      if (exp_tag.size() == 0) begin
        $error("unexpected estimator output");
      end else begin
        if (exp_tag[0] != out_srtt_tag || exp_srtt[0] != out_srtt || exp_rttvar[0] != out_rttvar) begin
          errors++;
          $error("tag %0d: srtt %0d rttvar %0d, expected tag %0d srtt %0d rttvar %0d",
                 out_srtt_tag, out_srtt, out_rttvar, exp_tag[0], exp_srtt[0], exp_rttvar[0]);
        end
        void'(exp_tag.pop_front());
        void'(exp_srtt.pop_front());
        void'(exp_rttvar.pop_front());
      end
    end
    if (!rst && out_rto_valid) begin
      checks = checks + 1;
      if (exp_rto_tag.size() == 0) begin
        $error("unexpected RTO output");
      end else begin
        if (exp_rto_tag[0] != out_rto_tag || exp_rto[0] != out_rto) begin
          errors++;
          $error("tag %0d: rto %0d, expected tag %0d rto %0d", out_rto_tag, out_rto,
                 exp_rto_tag[0], exp_rto[0]);
        end
        void'(exp_rto_tag.pop_front());
        void'(exp_rto.pop_front());
      end
    end
  end

  function automatic longint random_sample(input int mode);
    case (mode)
      0: return $urandom_range(0, 3);
      1: return $urandom_range(1, 2000);
      2: return $urandom_range(0, 32'h0fff_ffff);
      default: return (32'h0fff_ffff - $urandom_range(0, 16));
    endcase
  endfunction

  int tag;
  int mode;
  longint sample;

  initial begin
    in_valid    = 1'b0;
    in_tag      = '0;
    in_first    = 1'b0;
    in_sample   = '0;
    in_srtt     = '0;
    in_rttvar   = '0;
    cfg_rto_min = 32'd200;
    cfg_rto_max = 32'd60_000_000;
    for (int i = 0; i < TAGS; i++) begin
      ref_first[i] = 1;
      dut_first[i] = 1;
    end
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    // Tags are used round robin, so one tag returns after the estimator has written it back.
    for (int n = 0; n < SAMPLES; n++) begin
      if (n == SAMPLES / 2) begin
        repeat (6) @(posedge clk);
        cfg_rto_min <= 32'd1;
        cfg_rto_max <= 32'hffff_ffff;
      end
      tag = n % TAGS;
      mode = (n < SAMPLES / 4) ? $urandom_range(0, 1) : $urandom_range(0, 3);
      sample = random_sample(mode);
      @(negedge clk);
      if (n % 1000 == 999) begin
        ref_first[tag] = 1;
        dut_first[tag] = 1;
      end
      reference(tag, sample);
      in_valid  = 1'b1;
      in_tag    = tag[5:0];
      in_first  = dut_first[tag];
      in_sample = sample[27:0];
      in_srtt   = dut_srtt[tag];
      in_rttvar = dut_rttvar[tag];
      dut_first[tag] = 0;
      @(posedge clk);
      #0.1 in_valid = 1'b0;
      if ($urandom_range(0, 3) == 0) @(posedge clk);
    end
    repeat (8) @(posedge clk);

    // Reset with results in flight, then a first sample on the next cycle
    @(negedge clk);
    in_valid  = 1'b1;
    in_tag    = 6'd0;
    in_first  = 1'b1;
    in_sample = 28'd5;
    @(negedge clk);
    in_valid = 1'b0;
    rst = 1'b1;
    @(negedge clk);
    rst = 1'b0;
    if (out_srtt_valid || out_rto_valid) $error("estimator output valid right after reset");
    for (int i = 0; i < TAGS; i++) ref_first[i] = 1;
    reference(0, 100);
    in_valid  = 1'b1;
    in_first  = 1'b1;
    in_sample = 28'd100;
    @(negedge clk);
    in_valid = 1'b0;
    repeat (6) @(posedge clk);

    if (exp_tag.size() != 0 || exp_rto.size() != 0) $error("%0d results missing", exp_rto.size());
    if (checks < 2 * SAMPLES) $error("only %0d checks", checks);
    if (errors == 0) $display("PASS rtt_est: %0d checks", checks);
    $finish;
  end

endmodule
