// Per-session counter row in RAM with a forwarding read-modify-write pipeline.
module mst_instr_count_ram #(
    parameter integer FIELDS   = 4,
    parameter integer COUNT_W  = 48,
    parameter integer SESSIONS = 64
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        clear,
    input  wire                        inc_valid,
    input  wire [$clog2(SESSIONS)-1:0] inc_session,
    input  wire [$clog2(FIELDS+1)-1:0] inc_field,
    input  wire                        rd_en,
    input  wire [$clog2(SESSIONS)-1:0] rd_session,
    output wire                        rd_ready,
    output wire [  FIELDS*COUNT_W-1:0] rd_data
);

  localparam integer SESSION_W = $clog2(SESSIONS);
  localparam integer FIELD_W = $clog2(FIELDS + 1);
  localparam integer ROW_W = FIELDS * COUNT_W;

  // A row is only trusted once written since the last clear, so the RAM needs no init pass.
  reg [ SESSIONS-1:0] live_reg;

  // READ STAGE
  reg                 read_valid_reg;
  reg [SESSION_W-1:0] read_session_reg;
  reg [  FIELD_W-1:0] read_field_reg;

  always @(posedge clk) begin
    if (rst) read_valid_reg <= 1'b0;
    else read_valid_reg <= inc_valid;
  end

  always @(posedge clk) begin
    read_session_reg <= inc_session;
    read_field_reg   <= inc_field;
  end

  // UPDATE STAGE
  reg                     update_valid_reg;
  reg     [SESSION_W-1:0] update_session_reg;
  reg     [  FIELD_W-1:0] update_field_reg;
  reg                     update_live_reg;
  reg                     last_valid_reg;
  reg     [SESSION_W-1:0] last_session_reg;
  reg     [    ROW_W-1:0] last_row_reg;
  wire    [    ROW_W-1:0] main_rd_data;
  reg     [    ROW_W-1:0] old_row;
  reg     [    ROW_W-1:0] new_row;
  integer                 field;

  always @(posedge clk) begin
    if (rst) update_valid_reg <= 1'b0;
    else update_valid_reg <= read_valid_reg;
  end

  always @(posedge clk) begin
    update_session_reg <= read_session_reg;
    update_field_reg   <= read_field_reg;
    update_live_reg    <= live_reg[read_session_reg] & ~clear;
  end

  // The write of the previous update lands on the same edge as this row's read, and the RAM
  // returns old data then, so that write is taken from the last-write register instead.
  always @(*) begin
    if (last_valid_reg && last_session_reg == update_session_reg) old_row = last_row_reg;
    else if (update_live_reg) old_row = main_rd_data;
    else old_row = {ROW_W{1'b0}};

    for (field = 0; field < FIELDS; field = field + 1) begin
      new_row[field*COUNT_W+:COUNT_W] = old_row[field*COUNT_W+:COUNT_W] +
          {{(COUNT_W - 1) {1'b0}}, (update_field_reg == field[FIELD_W-1:0])};
    end
  end

  always @(posedge clk) begin
    if (rst) last_valid_reg <= 1'b0;
    else last_valid_reg <= update_valid_reg & ~clear;
  end

  always @(posedge clk) begin
    last_session_reg <= update_session_reg;
    last_row_reg     <= new_row;
  end

  // LIVE ROWS
  always @(posedge clk) begin
    if (rst || clear) live_reg <= {SESSIONS{1'b0}};
    else if (update_valid_reg) live_reg[update_session_reg] <= 1'b1;
  end

  // RAM
  // Register reads share the read port and take it in a cycle without an update read. The
  // instrumentation makes such a cycle within a fixed bound by holding back the order events.
  wire                 port_rd_en = read_valid_reg | rd_en;
  wire [SESSION_W-1:0] port_rd_addr = read_valid_reg ? read_session_reg : rd_session;
  reg                  register_live_reg;

  mst_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(SESSIONS)
  ) u_main (
      .clk    (clk),
      .wr_en  (update_valid_reg),
      .wr_addr(update_session_reg),
      .wr_data(new_row),
      .rd_en  (port_rd_en),
      .rd_addr(port_rd_addr),
      .rd_data(main_rd_data)
  );

  assign rd_ready = ~read_valid_reg;

  always @(posedge clk) begin
    if (rd_en && rd_ready) register_live_reg <= live_reg[rd_session] & ~clear;
  end

  assign rd_data = register_live_reg ? main_rd_data : {ROW_W{1'b0}};

endmodule
