// Free block list, order credits and background return of block chains.
module mst_rtx_free #(
    parameter integer BLOCKS  = 2048,
    parameter integer BLOCK_W = $clog2(BLOCKS),
    parameter integer COUNT_W = BLOCK_W + 1
) (
    input wire clk,
    input wire rst,

    input wire [COUNT_W-1:0] cfg_order_reserve,

    // ORDER CREDITS
    input  wire       ord_rsv_req,
    input  wire [1:0] ord_rsv_count,
    output wire       rtb_rsv_ok,
    input  wire       ord_rsv_release,
    input  wire [3:0] ord_rsv_release_count,
    input  wire       credit_consume,         // copy became a descriptor
    input  wire       copy_drop,              // copy aborted, its blocks go back
    input  wire [1:0] copy_count,

    // ALLOCATION
    output wire               alloc_valid,     // a block can be taken this cycle
    output wire [BLOCK_W-1:0] alloc_block,
    input  wire               copy_take,
    input  wire               dma_take,
    input  wire [        3:0] dma_book_count,  // blocks that a DMA segment needs
    output wire               dma_book_ok,
    input  wire               dma_book,        // with dma_book_ok: blocks booked for the segment
    input  wire               dma_unbook,      // a cut segment gives back its untaken bookings
    input  wire [        3:0] dma_unbook_count,

    // CHAIN RETURN
    input  wire               chain_valid,
    output wire               chain_ready,
    input  wire [BLOCK_W-1:0] chain_first,
    input  wire [        3:0] chain_count,
    output wire               next_rd_en,    // block next pointers, one cycle read
    output wire [BLOCK_W-1:0] next_rd_addr,
    input  wire [BLOCK_W-1:0] next_rd_data
);

  localparam [COUNT_W-1:0] ALL_BLOCKS = BLOCKS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] WINDOW_OFFSET = {{(COUNT_W - 5) {1'b0}}, 5'd16};
  localparam integer CHAIN_DEPTH = 4;
  localparam [2:0] CHAIN_FULL = 3'd4;
  localparam integer CHAIN_W = BLOCK_W + 4;

  // FREE LIST STATE
  // Blocks never used are handed out from a counter, so no sweep is needed after reset.
  reg  [COUNT_W-1:0] fresh_reg;  // blocks 0 .. fresh_reg-1 have left the counter
  reg  [BLOCK_W-1:0] fifo_rd_ptr_reg;
  reg  [BLOCK_W-1:0] fifo_wr_ptr_reg;
  reg  [COUNT_W-1:0] fifo_count_reg;
  reg  [COUNT_W-1:0] credit_reg;  // credits granted and not yet consumed or returned
  reg  [COUNT_W-1:0] booked_reg;  // blocks booked by the DMA and not yet taken

  // PREFETCH REGISTER
  reg                pre_valid_reg;
  reg  [BLOCK_W-1:0] pre_block_reg;
  reg                fill_pending_reg;  // a FIFO read is on its way into the prefetch register

  wire               take = pre_valid_reg && (copy_take || dma_take);
  wire               fresh_left = fresh_reg != ALL_BLOCKS;
  wire               fifo_left = fifo_count_reg != {COUNT_W{1'b0}};
  wire               refill = (!pre_valid_reg || take) && !fill_pending_reg;
  wire               refill_fresh = refill && fresh_left;
  wire               refill_fifo = refill && !fresh_left && fifo_left;

  // The refill is decided late in the cycle by a take, so it only picks a count summed before.
  wire [COUNT_W-1:0] fifo_count_up = fifo_count_reg + 1'b1;
  wire [COUNT_W-1:0] fifo_count_down = fifo_count_reg - 1'b1;

  wire               push;
  wire [BLOCK_W-1:0] push_block;
  wire [BLOCK_W-1:0] fifo_rd_data;

  // Pushes come every other cycle at most and refills never on two edges in a row, so a
  // push that meets a refill is written on the next edge.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mst_ram_queued #(
      .WIDTH(BLOCK_W),
      .DEPTH(BLOCKS),
      .QUEUE(2)
  ) u_fifo_ram (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (push),
      .wr_addr (fifo_wr_ptr_reg),
      .wr_data (push_block),
      .wr_ready(fifo_wr_ready),
      .rd_en   (refill_fifo),
      .rd_addr (fifo_rd_ptr_reg),
      .rd_data (fifo_rd_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg        <= {COUNT_W{1'b0}};
      fifo_rd_ptr_reg  <= {BLOCK_W{1'b0}};
      fifo_wr_ptr_reg  <= {BLOCK_W{1'b0}};
      fifo_count_reg   <= {COUNT_W{1'b0}};
      pre_valid_reg    <= 1'b0;
      pre_block_reg    <= {BLOCK_W{1'b0}};
      fill_pending_reg <= 1'b0;
    end else begin
      if (push) begin
        fifo_wr_ptr_reg <= fifo_wr_ptr_reg + 1'b1;
      end
      if (refill_fifo) begin
        fifo_rd_ptr_reg <= fifo_rd_ptr_reg + 1'b1;
      end
      if (push && !refill_fifo) begin
        fifo_count_reg <= fifo_count_up;
      end else if (!push && refill_fifo) begin
        fifo_count_reg <= fifo_count_down;
      end
      fill_pending_reg <= refill_fifo;

      if (refill_fresh) begin
        fresh_reg     <= fresh_reg + 1'b1;
        pre_block_reg <= fresh_reg[BLOCK_W-1:0];
        pre_valid_reg <= 1'b1;
      end else if (fill_pending_reg) begin
        pre_block_reg <= fifo_rd_data;
        pre_valid_reg <= 1'b1;
      end else if (take) begin
        pre_valid_reg <= 1'b0;
      end
    end
  end

  assign alloc_valid = pre_valid_reg;
  assign alloc_block = pre_block_reg;

  // COUNTS
  // Credits and DMA bookings are set against the free blocks. Blocks that a copy took
  // under a credit still held are counted once.
  reg  [COUNT_W-1:0] free_reg;
  reg  [COUNT_W-1:0] copy_held_reg;  // blocks taken by copies whose credit is still held

  wire [COUNT_W-1:0] rsv_count = {{(COUNT_W - 2) {1'b0}}, ord_rsv_count};
  wire [COUNT_W-1:0] book_count = {{(COUNT_W - 4) {1'b0}}, dma_book_count};
  wire [COUNT_W-1:0] unbook_count = {{(COUNT_W - 4) {1'b0}}, dma_unbook_count};
  wire [COUNT_W-1:0] drop_count = {{(COUNT_W - 2) {1'b0}}, copy_drop ? copy_count : 2'd0};
  wire               rsv_grant = ord_rsv_req && rtb_rsv_ok;
  wire               book_grant = dma_book && dma_book_ok;
  wire               copy_taken = pre_valid_reg && copy_take;
  wire               dma_taken = pre_valid_reg && dma_take && !copy_take;

  // The reserve is a configuration value, so it is taken through a register that is loaded on
  // every edge, reset included. A write to it takes effect one cycle later.
  reg  [COUNT_W-1:0] reserve_reg;

  // Free blocks that no credit or booking holds. The count is summed from the registers, so
  // the grants of a cycle, which come from unit inputs, end at the counters and room_reg.
  wire [COUNT_W-1:0] spare = free_reg + copy_held_reg - credit_reg - booked_reg;

  // The DMA books only while more blocks than the reserve stay free after it.
  assign dma_book_ok = !ord_rsv_req && spare >= reserve_reg + book_count;

  // DMA bookings
  // A booking, a block taken by the DMA and a segment cut by rst_bus fall in different states
  // of the DMA input, so at most one of them moves the count in a cycle. Each result is summed
  // from registers, and the bus reset, which arrives as late as any input, only chooses one.
  wire [COUNT_W-1:0] booked_more = booked_reg + book_count;
  wire [COUNT_W-1:0] booked_less = booked_reg - 1'b1;
  wire [COUNT_W-1:0] booked_cut = booked_reg - unbook_count;

  always @(posedge clk) begin
    if (rst) begin
      credit_reg    <= {COUNT_W{1'b0}};
      booked_reg    <= {COUNT_W{1'b0}};
      copy_held_reg <= {COUNT_W{1'b0}};
      free_reg      <= ALL_BLOCKS;
    end else begin : counts
      reg [COUNT_W-1:0] credit_base;
      reg [COUNT_W-1:0] held_next;
      reg [COUNT_W-1:0] free_next;
      free_next   = free_reg - {{(COUNT_W - 1) {1'b0}}, take} + {{(COUNT_W - 1) {1'b0}}, push};
      credit_base = credit_reg;
      held_next   = copy_held_reg;
      if (ord_rsv_release) begin
        credit_base = credit_base - {{(COUNT_W - 4) {1'b0}}, ord_rsv_release_count};
      end
      if (credit_consume) begin
        credit_base = credit_base - {{(COUNT_W - 2) {1'b0}}, copy_count};
      end
      if (credit_consume || copy_drop) begin
        held_next = held_next - {{(COUNT_W - 2) {1'b0}}, copy_count};
      end
      if (copy_taken) begin
        held_next = held_next + 1'b1;
      end

      if (dma_unbook) begin
        booked_reg <= booked_cut;
      end else if (book_grant) begin
        booked_reg <= booked_more;
      end else if (dma_taken) begin
        booked_reg <= booked_less;
      end

      // the grant last, as it depends on the spare count
      credit_reg    <= credit_base + (rsv_grant ? rsv_count : {COUNT_W{1'b0}});
      copy_held_reg <= held_next;
      free_reg      <= free_next;
    end
  end

  // ORDER CREDIT ANSWER
  // rtb_rsv_ok leaves through a multiplexer only. Registers hold whether the spare count that
  // the edge leaves covers 3, 2 and 1 blocks, once for a booking, once for a cut and once for
  // neither, and flags of the booking and the cut pick one, so that rst_bus meets no adder. A
  // take or a consumed credit moves two counters alike and is left out.
  reg [2:0] room_kept_reg;
  reg [2:0] room_cut_reg;
  reg [2:0] room_booked_reg;
  reg cut_seen_reg;
  reg book_seen_reg;

  wire [        2:0] room_now = cut_seen_reg ? room_cut_reg
      : book_seen_reg ? room_booked_reg : room_kept_reg;
  wire [3:0] room = {room_now, 1'b1};

  // The order port's release r and grant g come late in the cycle. The spare count s + r - g is
  // below n only where s + 16 lies in 16-(r-g) .. 16-(r-g)+n-1, a window inside 1 .. 21, so r
  // and g meet the count in a compare of its low five bits and not in an adder.
  wire [4:0] release_amount = ord_rsv_release ? {1'b0, ord_rsv_release_count} : 5'd0;
  wire [4:0] grant_amount = rsv_grant ? {3'd0, ord_rsv_count} : 5'd0;
  wire [4:0] credit_change = release_amount - grant_amount;
  wire [COUNT_W-1:0] shifted_kept = spare + {{(COUNT_W - 1) {1'b0}}, push} - drop_count
      + WINDOW_OFFSET;
  wire [COUNT_W-1:0] shifted_cut = shifted_kept + unbook_count;
  wire [COUNT_W-1:0] shifted_booked = shifted_kept - book_count;

  function room_after;
    input [COUNT_W-1:0] shifted;
    input [4:0] change;
    input [1:0] need;
    reg [4:0] window_start;
    reg [4:0] window_end;
    begin
      window_start = 5'd16 - change;
      window_end = window_start + {3'd0, need};
      room_after = shifted[COUNT_W-1:5] != {(COUNT_W - 5) {1'b0}} || shifted[4:0] < window_start
          || shifted[4:0] >= window_end;
    end
  endfunction

  function [2:0] rooms_after;
    input [COUNT_W-1:0] shifted;
    input [4:0] change;
    begin
      rooms_after = {
        room_after(shifted, change, 2'd3),
        room_after(shifted, change, 2'd2),
        room_after(shifted, change, 2'd1)
      };
    end
  endfunction

  assign rtb_rsv_ok = room[ord_rsv_count];

  always @(posedge clk) begin
    if (rst) begin
      room_kept_reg   <= rooms_after(ALL_BLOCKS + WINDOW_OFFSET, 5'd0);
      room_cut_reg    <= rooms_after(ALL_BLOCKS + WINDOW_OFFSET, 5'd0);
      room_booked_reg <= rooms_after(ALL_BLOCKS + WINDOW_OFFSET, 5'd0);
      cut_seen_reg    <= 1'b0;
      book_seen_reg   <= 1'b0;
    end else begin
      room_kept_reg   <= rooms_after(shifted_kept, credit_change);
      room_cut_reg    <= rooms_after(shifted_cut, credit_change);
      room_booked_reg <= rooms_after(shifted_booked, credit_change);
      cut_seen_reg    <= dma_unbook;
      book_seen_reg   <= book_grant;
    end
  end

  always @(posedge clk) begin
    reserve_reg <= cfg_order_reserve;
  end


  // CHAIN RETURN
  // Chains wait in a short queue, and one block goes back every other cycle.
  reg  [CHAIN_W-1:0] chain_mem_reg                                          [0:CHAIN_DEPTH-1];
  reg  [        1:0] chain_rd_reg;
  reg  [        1:0] chain_wr_reg;
  reg  [        2:0] chain_fill_reg;
  reg                walk_active_reg;
  reg                walk_wait_reg;  // next pointer read in flight
  reg  [BLOCK_W-1:0] walk_block_reg;
  reg  [        3:0] walk_left_reg;  // blocks after walk_block_reg

  wire               chain_push = chain_valid && chain_ready;
  wire               chain_pop = !walk_active_reg && chain_fill_reg != 3'd0;
  wire [CHAIN_W-1:0] chain_head = chain_mem_reg[chain_rd_reg];
  wire [BLOCK_W-1:0] head_first = chain_head[BLOCK_W-1:0];
  wire [        3:0] head_count = chain_head[BLOCK_W+:4];

  assign chain_ready  = chain_fill_reg != CHAIN_FULL;
  assign push         = walk_active_reg && !walk_wait_reg;
  assign push_block   = walk_block_reg;
  assign next_rd_en   = push && walk_left_reg != 4'd0;
  assign next_rd_addr = walk_block_reg;

  always @(posedge clk) begin
    if (chain_push) begin
      chain_mem_reg[chain_wr_reg] <= {chain_count, chain_first};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      chain_rd_reg    <= 2'd0;
      chain_wr_reg    <= 2'd0;
      chain_fill_reg  <= 3'd0;
      walk_active_reg <= 1'b0;
      walk_wait_reg   <= 1'b0;
      walk_block_reg  <= {BLOCK_W{1'b0}};
      walk_left_reg   <= 4'd0;
    end else begin
      if (chain_push) begin
        chain_wr_reg <= chain_wr_reg + 2'd1;
      end
      if (chain_pop) begin
        chain_rd_reg <= chain_rd_reg + 2'd1;
      end
      chain_fill_reg <= chain_fill_reg + {2'd0, chain_push} - {2'd0, chain_pop};

      if (chain_pop) begin
        walk_active_reg <= 1'b1;
        walk_wait_reg   <= 1'b0;
        walk_block_reg  <= head_first;
        walk_left_reg   <= head_count - 4'd1;
      end else if (walk_active_reg && walk_wait_reg) begin
        walk_wait_reg  <= 1'b0;
        walk_block_reg <= next_rd_data;
      end else if (push) begin
        if (walk_left_reg == 4'd0) begin
          walk_active_reg <= 1'b0;
        end else begin
          walk_wait_reg <= 1'b1;
          walk_left_reg <= walk_left_reg - 4'd1;
        end
      end
    end
  end

endmodule
