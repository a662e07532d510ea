// Per-session counts of the host segments, bytes and descriptors that the DMA finished.
module mst_host_count #(
    parameter integer SESSIONS = 64
) (
    input wire clk,
    input wire rst,

    // DMA TO RETRANSMIT BUFFER
    input wire        dma_seg_valid,
    input wire        dma_seg_ready,
    input wire [ 5:0] dma_seg_session,
    input wire [10:0] dma_seg_len,
    input wire        dma_dat_valid,
    input wire        dma_dat_ready,
    input wire        dma_dat_last,
    input wire        dma_dat_error,

    // DESCRIPTORS THE DMA FINISHED
    input wire       dma_desc_finish,
    input wire [5:0] dma_desc_session,

    // SESSION RESETS BY THE ENGINE
    input wire       eng_reset_stb,
    input wire [5:0] eng_reset_session,

    // SESSION COMMANDS
    input wire        reg_req,
    input wire        reg_we,
    // Only the command offset, code and session are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [19:0] reg_addr,
    input wire [31:0] reg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        reg_sel_command,
    input wire        command_reg_ack,
    input wire        command_reg_err,

    // SESSION OPENS
    output wire       hsc_open_valid,
    output wire [5:0] hsc_open_session,

    // STATUS READ PORT, ONE CYCLE LIKE THE ENGINE'S
    input  wire [ 5:0] stb_status_session,
    output reg  [31:0] hsc_st_segments,
    output reg  [31:0] hsc_st_bytes,
    output reg  [31:0] hsc_st_descriptors
);

  `include "mst_defs.vh"

  localparam [11:0] CMD_OFFSET = 12'h000;

  // SEGMENT IN PROGRESS
  // The buffer takes a segment whole when its last beat arrives with no read error on any beat.
  // Both handshakes are gated by either reset inside the buffer, so a segment cut by rst_bus
  // never shows its last beat and is not counted. The buffer also drops a segment whose session
  // the engine resets from the edge its header is taken up to the edge of its last beat, so such
  // a segment is marked stale here on the same edges.
  reg seg_session_valid_reg;
  reg [MST_SESSION_W-1:0] seg_session_reg;
  reg [10:0] seg_len_reg;
  reg seg_error_reg;
  reg seg_stale_reg;

  wire header_taken = dma_seg_valid && dma_seg_ready;
  wire beat_taken = dma_dat_valid && dma_dat_ready;
  wire reset_header = eng_reset_stb &&
      (eng_reset_session[MST_SESSION_W-1:0] == dma_seg_session[MST_SESSION_W-1:0]);
  wire reset_current = eng_reset_stb && (eng_reset_session[MST_SESSION_W-1:0] == seg_session_reg);
  wire last_taken = beat_taken && dma_dat_last && seg_session_valid_reg;
  wire last_stale = seg_stale_reg || reset_current;
  wire segment_kept = last_taken && !seg_error_reg && !dma_dat_error && !last_stale;

  always @(posedge clk) begin
    if (rst) begin
      seg_session_valid_reg <= 1'b0;
      seg_error_reg         <= 1'b0;
      seg_stale_reg         <= 1'b0;
    end else if (header_taken) begin
      seg_session_valid_reg <= 1'b1;
      seg_error_reg         <= 1'b0;
      seg_stale_reg         <= reset_header;
    end else begin
      if (beat_taken) begin
        seg_error_reg <= seg_error_reg || dma_dat_error;
      end
      if (reset_current) begin
        seg_stale_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (header_taken) begin
      seg_session_reg <= dma_seg_session[MST_SESSION_W-1:0];
      seg_len_reg     <= dma_seg_len;
    end
  end

  // OPEN COMMANDS
  // An accepted active or passive open clears the session's counts on the edge of its answer.
  // The command word stays on the register bus until the answer.
  reg open_pending_reg;
  reg [MST_SESSION_W-1:0] open_session_reg;

  wire command_write = reg_req && reg_sel_command && reg_we && (reg_addr[11:0] == CMD_OFFSET);
  wire open_code = (reg_wdata[2:0] == MST_CMD_OPEN) || (reg_wdata[2:0] == MST_CMD_LISTEN);

  always @(posedge clk) begin
    if (rst) begin
      open_pending_reg <= 1'b0;
    end else if (command_write) begin
      open_pending_reg <= open_code;
    end else if (command_reg_ack) begin
      open_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (command_write) begin
      open_session_reg <= reg_wdata[8+:MST_SESSION_W];
    end
  end

  // COUNT STAGE
  // The DMA reports a descriptor one edge after it finishes, which for a segment is the edge of
  // its last beat, so the stale mark of that beat is kept for one edge to meet the report.
  reg                     count_valid_reg;
  reg                     stale_end_reg;
  reg [MST_SESSION_W-1:0] count_session_reg;
  reg [             10:0] count_len_reg;
  reg                     clear_valid_reg;
  reg [MST_SESSION_W-1:0] clear_session_reg;

  always @(posedge clk) begin
    if (rst) begin
      count_valid_reg <= 1'b0;
      stale_end_reg   <= 1'b0;
      clear_valid_reg <= 1'b0;
    end else begin
      count_valid_reg <= segment_kept;
      stale_end_reg   <= last_taken && last_stale;
      clear_valid_reg <= open_pending_reg && command_reg_ack && !command_reg_err;
    end
    count_session_reg <= seg_session_reg;
    count_len_reg     <= seg_len_reg;
    clear_session_reg <= open_session_reg;
  end

  // The throttle loads the session's bucket on the edge of this clear.
  assign hsc_open_valid   = clear_valid_reg;
  assign hsc_open_session = clear_session_reg;

  // COUNTERS
  // A clear of the session being counted on the same edge wins, because the segment belongs to
  // the connection before the open.
  reg [31:0] segments_reg[0:SESSIONS-1];
  reg [31:0] bytes_reg[0:SESSIONS-1];
  reg [31:0] descriptors_reg[0:SESSIONS-1];
  wire [MST_SESSION_W-1:0] desc_session = dma_desc_session[MST_SESSION_W-1:0];
  wire desc_count = dma_desc_finish && !stale_end_reg;
  wire [31:0] segments_next = segments_reg[count_session_reg] + 32'd1;
  wire [31:0] bytes_next = bytes_reg[count_session_reg] + {21'd0, count_len_reg};
  wire [31:0] descriptors_next = descriptors_reg[desc_session] + 32'd1;
  integer s;

  always @(posedge clk) begin
    for (s = 0; s < SESSIONS; s = s + 1) begin
      if (rst) begin
        segments_reg[s]    <= 32'd0;
        bytes_reg[s]       <= 32'd0;
        descriptors_reg[s] <= 32'd0;
      end else if (clear_valid_reg && clear_session_reg == s[MST_SESSION_W-1:0]) begin
        segments_reg[s]    <= 32'd0;
        bytes_reg[s]       <= 32'd0;
        descriptors_reg[s] <= 32'd0;
      end else begin
        if (count_valid_reg && count_session_reg == s[MST_SESSION_W-1:0]) begin
          segments_reg[s] <= segments_next;
          bytes_reg[s]    <= bytes_next;
        end
        if (desc_count && desc_session == s[MST_SESSION_W-1:0]) begin
          descriptors_reg[s] <= descriptors_next;
        end
      end
    end
  end

  always @(posedge clk) begin
    hsc_st_segments    <= segments_reg[stb_status_session];
    hsc_st_bytes       <= bytes_reg[stb_status_session];
    hsc_st_descriptors <= descriptors_reg[stb_status_session];
  end

endmodule
