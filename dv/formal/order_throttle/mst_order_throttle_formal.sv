// Formal harness of mst_order_throttle with two sessions and a ghost count of tokens.
module mst_order_throttle_formal #(
    parameter integer BURST_MAX = 1023,  // largest THR_BURST written
    parameter integer PERIOD_MAX = 65535,  // largest THR_PERIOD written
    parameter integer TICK_MAX = 65535  // largest THR_TICK_CYCLES
) (
    input wire clk,
    input wire rst,

    input wire [15:0] cfg_tick_cycles,
    input wire        cfg_wr_valid,
    input wire        cfg_wr_session,
    input wire [ 1:0] cfg_wr_sel,
    input wire [15:0] cfg_wr_data,
    input wire        open_valid,
    input wire        open_session,
    input wire        rd_session,
    input wire        chk_valid,
    input wire [ 1:0] chk_tag,
    input wire        chk_session,
    input wire        chk_take,
    input wire [ 3:0] slot_end,
    input wire [ 3:0] slot_end_sent,
    input wire [ 3:0] slot_session,
    input wire [ 1:0] host_pending,
    input wire [ 1:0] host_behind,
    input wire        host_take,
    input wire        host_take_session,
    input wire        host_return,
    input wire        host_spend
);

  localparam integer SESSIONS = 2;
  localparam [1:0] SEL_EN = 2'd0;
  localparam [1:0] SEL_BURST = 2'd1;
  localparam [1:0] SEL_PERIOD = 2'd2;
  localparam [1:0] SEL_HOST = 2'd3;

  wire       rd_en;
  wire       rd_host;
  wire [9:0] rd_burst;
  wire [15:0] rd_period;
  wire [9:0] rd_tokens;
  wire       chk_throttled;
  wire [1:0] host_ok;

  mst_order_throttle #(
      .SESSIONS(SESSIONS)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .cfg_tick_cycles  (cfg_tick_cycles),
      .cfg_wr_valid     (cfg_wr_valid),
      .cfg_wr_session   (cfg_wr_session),
      .cfg_wr_sel       (cfg_wr_sel),
      .cfg_wr_data      (cfg_wr_data),
      .open_valid       (open_valid),
      .open_session     (open_session),
      .rd_session       (rd_session),
      .rd_en            (rd_en),
      .rd_host          (rd_host),
      .rd_burst         (rd_burst),
      .rd_period        (rd_period),
      .rd_tokens        (rd_tokens),
      .chk_valid        (chk_valid),
      .chk_tag          (chk_tag),
      .chk_session      (chk_session),
      .chk_throttled    (chk_throttled),
      .chk_take         (chk_take),
      .slot_end         (slot_end),
      .slot_end_sent    (slot_end_sent),
      .slot_session     (slot_session),
      .host_pending     (host_pending),
      .host_behind      (host_behind),
      .host_ok          (host_ok),
      .host_take        (host_take),
      .host_take_session(host_take_session),
      .host_return      (host_return),
      .host_spend       (host_spend),
      .host_served      (2'b00)  // the unit only masks the free host_pending with it
  );

  // ENVIRONMENT
  // Order control opens a slot at a take and keeps it, with its session, through the edge after
  // the slot ends. The scheduler holds one prepared host frame at a time.
  reg past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  reg [3:0] busy_reg;
  reg [3:0] ending_reg;  // ended on the last edge
  reg [3:0] ending_sent_reg;
  reg [3:0] freed_reg;  // free again since the last edge
  reg [3:0] owner_reg;
  reg prepared_reg;

  always @(posedge clk) begin : b_neighbours
    integer i;
    if (rst) begin
      busy_reg <= 4'd0;
      ending_reg <= 4'd0;
      ending_sent_reg <= 4'd0;
      freed_reg <= 4'd0;
      prepared_reg <= 1'b0;
    end else begin
      ending_reg <= slot_end;
      ending_sent_reg <= slot_end & slot_end_sent;
      freed_reg <= ending_reg;
      for (i = 0; i < 4; i = i + 1) begin
        if (ending_reg[i]) busy_reg[i] <= 1'b0;
        if (chk_valid && chk_take && chk_tag == i) begin
          busy_reg[i] <= 1'b1;
          owner_reg[i] <= chk_session;
        end
      end
      if (host_return || host_spend) prepared_reg <= 1'b0;
      if (host_take) prepared_reg <= 1'b1;
    end
  end

  always @(*) begin : b_assume
    integer i;
    if (!past_valid) assume (rst);
    if (chk_valid) assume (!busy_reg[chk_tag] && slot_session[chk_tag] == chk_session);
    if (chk_take) assume (chk_valid && !chk_throttled);
    for (i = 0; i < 4; i = i + 1) begin
      if (busy_reg[i]) assume (slot_session[i] == owner_reg[i]);
      if (slot_end[i]) assume (busy_reg[i] && !ending_reg[i]);
    end
    if (host_return || host_spend) assume (prepared_reg);
    assume (!(host_return && host_spend));
    if (host_take) begin
      assume (!prepared_reg || host_return || host_spend);
      assume (host_ok[host_take_session]);
    end
    if (cfg_wr_valid && cfg_wr_sel == SEL_BURST) begin
      assume (cfg_wr_data[9:0] != 10'd0 && cfg_wr_data[9:0] <= BURST_MAX);
    end
    if (cfg_wr_valid && cfg_wr_sel == SEL_PERIOD) begin
      assume (cfg_wr_data != 16'd0 && cfg_wr_data <= PERIOD_MAX);
    end
    assume (cfg_tick_cycles >= SESSIONS && cfg_tick_cycles <= TICK_MAX);
  end

  // GHOST TOKENS
  // The harness keeps its own copy of the configuration and the holds, and a count of each
  // session's tokens: refills add one, spends take one, a load sets THR_BURST or the holds, and
  // a lowering write or a return over the burst brings the count down to the larger of the two.
  // An order's spend or return, and the end of its hold, come on the edge after its end.
  reg [1:0] g_en_reg;
  reg [1:0] g_host_en_reg;
  reg [9:0] g_burst_reg[0:1];
  reg [3:0] g_held_reg;
  reg g_host_held_reg;
  reg g_host_session_reg;
  reg [10:0] g_tokens_reg[0:1];

  wire [3:0] g_take = (chk_valid && chk_take && g_en_reg[chk_session]) ? (4'b0001 << chk_tag) : 4'b0000;
  wire [3:0] g_held_next = g_take | (g_held_reg & ~ending_reg);
  wire [3:0] g_owner_next;
  wire g_host_grab = host_take && g_en_reg[host_take_session] && g_host_en_reg[host_take_session];
  wire g_host_next = g_host_grab || (g_host_held_reg && !host_return && !host_spend);
  wire g_host_session_next = g_host_grab ? host_take_session : g_host_session_reg;
  wire g_burst_write = cfg_wr_valid && cfg_wr_sel == SEL_BURST;
  wire [9:0] g_new_burst = cfg_wr_data[9:0];

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_owner
      assign g_owner_next[g] = g_take[g] ? chk_session : owner_reg[g];
    end
  endgenerate

  reg [2:0] g_spends[0:1];
  reg [2:0] g_holds_next[0:1];
  reg [2:0] g_holds[0:1];
  reg [10:0] g_tokens_next[0:1];

  always @(*) begin : b_ghost
    integer s;
    integer i;
    reg [10:0] level;
    reg [10:0] cap;
    for (s = 0; s < SESSIONS; s = s + 1) begin
      g_spends[s] = {2'b00, host_spend && g_host_held_reg && g_host_session_reg == s};
      g_holds_next[s] = {2'b00, g_host_next && g_host_session_next == s};
      g_holds[s] = {2'b00, g_host_held_reg && g_host_session_reg == s};
      for (i = 0; i < 4; i = i + 1) begin
        g_spends[s] = g_spends[s] +
            {2'b00, ending_sent_reg[i] && g_held_reg[i] && owner_reg[i] == s};
        g_holds_next[s] = g_holds_next[s] + {2'b00, g_held_next[i] && g_owner_next[i] == s};
        g_holds[s] = g_holds[s] + {2'b00, g_held_reg[i] && owner_reg[i] == s};
      end
      level = g_tokens_reg[s] + {10'd0, dut.refill_added && dut.scan_session_reg == s} -
          {8'd0, g_spends[s]};
      cap = ({1'b0, g_burst_reg[s]} > {8'd0, g_holds_next[s]}) ? {1'b0, g_burst_reg[s]} :
          {8'd0, g_holds_next[s]};
      if (level > cap) level = cap;
      if ((open_valid && open_session == s) ||
          (cfg_wr_valid && cfg_wr_sel == SEL_EN && cfg_wr_data[0] && !g_en_reg[s] &&
           cfg_wr_session == s)) begin
        level = cap;
      end
      if (g_burst_write && cfg_wr_session == s) begin
        cap = ({1'b0, g_new_burst} > {8'd0, g_holds_next[s]}) ? {1'b0, g_new_burst} :
            {8'd0, g_holds_next[s]};
        if (level > cap) level = cap;
      end
      g_tokens_next[s] = level;
    end
  end

  always @(posedge clk) begin : b_ghost_regs
    integer s;
    if (rst) begin
      g_en_reg <= 2'b00;
      g_host_en_reg <= 2'b00;
      g_held_reg <= 4'd0;
      g_host_held_reg <= 1'b0;
      g_host_session_reg <= 1'b0;
      for (s = 0; s < SESSIONS; s = s + 1) begin
        g_burst_reg[s] <= 10'd16;
        g_tokens_reg[s] <= 11'd0;
      end
    end else begin
      if (cfg_wr_valid && cfg_wr_sel == SEL_EN) g_en_reg[cfg_wr_session] <= cfg_wr_data[0];
      if (cfg_wr_valid && cfg_wr_sel == SEL_HOST) g_host_en_reg[cfg_wr_session] <= cfg_wr_data[0];
      if (g_burst_write) g_burst_reg[cfg_wr_session] <= g_new_burst;
      g_held_reg <= g_held_next;
      g_host_held_reg <= g_host_next;
      g_host_session_reg <= g_host_session_next;
      for (s = 0; s < SESSIONS; s = s + 1) g_tokens_reg[s] <= g_tokens_next[s];
    end
  end

  // UNIT VIEW
  // A registered take still has its token in free_reg and no hold bit yet.
  wire [3:0] pend = dut.take_reg ? (4'b0001 << dut.take_tag_reg) : 4'b0000;
  wire [3:0] held = dut.hold_reg | pend;
  reg [10:0] free_view[0:1];
  reg [2:0] holds[0:1];
  reg [10:0] level[0:1];

  always @(*) begin : b_view
    integer s;
    integer i;
    for (s = 0; s < SESSIONS; s = s + 1) begin
      free_view[s] = {1'b0, dut.free_reg[s]} - {10'd0, dut.take_reg && dut.take_session_reg == s};
      holds[s] = {2'b00, dut.host_hold_reg && dut.host_session_reg == s};
      for (i = 0; i < 4; i = i + 1) holds[s] = holds[s] + {2'b00, held[i] && slot_session[i] == s};
      level[s] = free_view[s] + {10'd0, dut.credit_reg[s]} + {8'd0, holds[s]};
    end
  end

  // PROPERTIES
  always @(*) begin : b_assert
    integer s;
    integer i;
    if (past_valid) begin
      for (s = 0; s < SESSIONS; s = s + 1) begin
        // bounds
        assert (dut.free_reg[s] >= {9'd0, dut.take_reg && dut.take_session_reg == s});
        assert (level[s] <= {1'b0, dut.burst_reg[s]} ||
                ({7'd0, holds[s]} > dut.burst_reg[s] && free_view[s] == 11'd0 && !dut.credit_reg[s]));

        // conservation
        assert (level[s] == g_tokens_reg[s]);

        // helpers: configuration, flags and holds agree with the harness
        assert (dut.en_reg[s] == g_en_reg[s]);
        assert (dut.host_en_reg[s] == g_host_en_reg[s]);
        assert (dut.burst_reg[s] == g_burst_reg[s]);
        assert (dut.zero_reg[s] == (dut.free_reg[s] == 10'd0));
        assert (dut.one_reg[s] == (dut.free_reg[s] == 10'd1));
        assert (dut.over_reg[s] == ({7'd0, holds[s]} > dut.burst_reg[s]));
        assert (holds[s] == g_holds[s]);
      end
      for (i = 0; i < 4; i = i + 1) begin
        assert (held[i] == g_held_reg[i]);
        assert (!(dut.hold_reg[i] && pend[i]));
        if (g_held_reg[i]) assert (busy_reg[i]);
        assert (dut.end_reg[i] == ending_reg[i]);
        if (ending_reg[i]) assert (busy_reg[i] && dut.end_sent_reg[i] == ending_sent_reg[i]);
      end
      assert ((ending_sent_reg & ~ending_reg) == 4'd0);
      if (dut.take_reg) begin
        assert (busy_reg[dut.take_tag_reg] && owner_reg[dut.take_tag_reg] == dut.take_session_reg);
        assert (!ending_reg[dut.take_tag_reg]);
      end
      assert (dut.host_hold_reg == g_host_held_reg);
      if (g_host_held_reg) assert (prepared_reg && dut.host_session_reg == g_host_session_reg);

      // a refill only below the burst
      if (dut.refill_added) begin
        assert (g_tokens_reg[dut.scan_session_reg] < {1'b0, g_burst_reg[dut.scan_session_reg]});
      end
    end
  end

  // COVER
  reg [2:0] g_returns[0:1];
  reg visit_spend;
  always @(*) begin : b_returns
    integer s;
    integer i;
    for (s = 0; s < SESSIONS; s = s + 1) begin
      g_returns[s] = {2'b00, host_return && g_host_held_reg && g_host_session_reg == s};
      for (i = 0; i < 4; i = i + 1) begin
        g_returns[s] = g_returns[s] +
            {2'b00, ending_reg[i] && !ending_sent_reg[i] && g_held_reg[i] && owner_reg[i] == s};
      end
    end
    visit_spend = 1'b0;
    for (i = 0; i < 4; i = i + 1) begin
      if (ending_sent_reg[i] && g_held_reg[i] && owner_reg[i] == dut.scan_session_reg) begin
        visit_spend = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (past_valid && !rst) begin
      cover (dut.refill_added && g_tokens_reg[dut.scan_session_reg] + 11'd1 ==
             {1'b0, g_burst_reg[dut.scan_session_reg]});
      cover (dut.refill && !dut.refill_added);
      cover (g_returns[0] >= 3'd2);
      cover (g_host_grab && dut.credit_reg[host_take_session]);
      cover (dut.refill_to_credit);
      cover (dut.refill_to_credit && host_behind[dut.scan_session_reg] &&
             !host_pending[dut.scan_session_reg]);
      cover (dut.over_reg[0] && g_returns[0] != 3'd0);
      cover (dut.refill && !dut.refill_added && visit_spend);
      cover (chk_valid && chk_take && g_en_reg[chk_session] && freed_reg[chk_tag]);
      cover (g_burst_write && cfg_wr_session == chk_session && chk_take && g_en_reg[chk_session] &&
             g_tokens_reg[chk_session] > {1'b0, g_new_burst});
    end
  end

endmodule
