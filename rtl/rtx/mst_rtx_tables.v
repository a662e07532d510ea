// Segment tables of the retransmit store, indexed by a segment's first block.
module mst_rtx_tables #(
    parameter integer BLOCKS = 2048,
    parameter integer BLOCK_W = $clog2(BLOCKS),
    parameter integer INFO_W = 39,
    parameter integer TABLE_QUEUE = 2
) (
    input wire clk,
    input wire rst,

    // WRITES
    input wire               seq_wr_en,
    input wire [BLOCK_W-1:0] seq_wr_addr,
    input wire [       31:0] seq_wr_data,
    input wire               info_wr_en,
    input wire [BLOCK_W-1:0] info_wr_addr,
    input wire [ INFO_W-1:0] info_wr_data,
    input wire               link_wr_en,
    input wire [BLOCK_W-1:0] link_wr_addr,
    input wire [BLOCK_W-1:0] link_wr_data,

    // LIST SEQUENCER READS
    input  wire               list_rd_en,
    input  wire [BLOCK_W-1:0] list_rd_addr,
    output wire [       31:0] list_seq,
    output wire [ INFO_W-1:0] list_info,
    output wire [BLOCK_W-1:0] list_link,

    // LOOKUP READS
    input  wire               look_rd_en,
    input  wire [BLOCK_W-1:0] look_rd_addr,
    output wire [       31:0] look_seq,
    output wire [ INFO_W-1:0] look_info
);

  // Sequence and info tables have a copy for the list sequencer and one for lookups.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] table_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mst_ram_queued #(
      .WIDTH(32),
      .DEPTH(BLOCKS),
      .QUEUE(TABLE_QUEUE)
  ) u_seq_list (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (seq_wr_en),
      .wr_addr (seq_wr_addr),
      .wr_data (seq_wr_data),
      .wr_ready(table_wr_ready[0]),
      .rd_en   (list_rd_en),
      .rd_addr (list_rd_addr),
      .rd_data (list_seq)
  );

  mst_ram_queued #(
      .WIDTH(32),
      .DEPTH(BLOCKS),
      .QUEUE(TABLE_QUEUE)
  ) u_seq_look (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (seq_wr_en),
      .wr_addr (seq_wr_addr),
      .wr_data (seq_wr_data),
      .wr_ready(table_wr_ready[1]),
      .rd_en   (look_rd_en),
      .rd_addr (look_rd_addr),
      .rd_data (look_seq)
  );

  mst_ram_queued #(
      .WIDTH(INFO_W),
      .DEPTH(BLOCKS),
      .QUEUE(TABLE_QUEUE)
  ) u_info_list (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (info_wr_en),
      .wr_addr (info_wr_addr),
      .wr_data (info_wr_data),
      .wr_ready(table_wr_ready[2]),
      .rd_en   (list_rd_en),
      .rd_addr (list_rd_addr),
      .rd_data (list_info)
  );

  mst_ram_queued #(
      .WIDTH(INFO_W),
      .DEPTH(BLOCKS),
      .QUEUE(TABLE_QUEUE)
  ) u_info_look (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (info_wr_en),
      .wr_addr (info_wr_addr),
      .wr_data (info_wr_data),
      .wr_ready(table_wr_ready[3]),
      .rd_en   (look_rd_en),
      .rd_addr (look_rd_addr),
      .rd_data (look_info)
  );

  mst_ram_queued #(
      .WIDTH(BLOCK_W),
      .DEPTH(BLOCKS),
      .QUEUE(TABLE_QUEUE)
  ) u_link (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (link_wr_en),
      .wr_addr (link_wr_addr),
      .wr_data (link_wr_data),
      .wr_ready(table_wr_ready[4]),
      .rd_en   (list_rd_en),
      .rd_addr (list_rd_addr),
      .rd_data (list_link)
  );

endmodule
