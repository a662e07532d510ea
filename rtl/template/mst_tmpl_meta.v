// Template metadata in two one-port copies, read by ARMs and written by commits.
module mst_tmpl_meta (
    input wire clk,
    input wire rst,

    // COMMIT WRITE
    input wire         write,       // first copy on swap, then the other one
    input wire         swap,        // reads turn over to the copy written on this edge
    input wire [  8:0] write_addr,
    input wire [  8:0] len,
    input wire [ 15:0] psum,
    input wire [ 15:0] lsum,
    input wire [  7:0] fixsum,
    input wire [  3:0] fld_en,
    input wire [  7:0] fld_kind,
    input wire [ 31:0] fld_off,
    input wire [ 19:0] fld_width,
    input wire [ 15:0] fld_scale,
    input wire [255:0] fld_limit,
    input wire         slot_en,
    input wire [  7:0] slot_off,
    input wire [ 15:0] slot_value,
    input wire         trl_en,
    input wire [  7:0] trl_off,

    // VALID TEMPLATES
    input wire [511:0] valid,
    input wire         write_valid_next, // valid bit of write_addr after this edge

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
    output wire [  7:0] tpl_meta_trl_off
);

  `include "mst_defs.vh"

  localparam integer TPL_COUNT = MST_SESSIONS * MST_TMPLS;
  localparam integer IDX_W = MST_SESSION_W + MST_TMPL_W;
  localparam integer META_W = 9 + 16 + 16 + 8 + 4 + 8 + 32 + 20 + 16 + 256 + 1 + 8 + 16 + 1 + 8;
  localparam integer SELECT_COPIES = 8;
  localparam integer SELECT_SPAN = (META_W + SELECT_COPIES - 1) / SELECT_COPIES;

  // METADATA COPIES
  // An ARM read never waits for a commit, because it reads the copy that the commit is not
  // writing. The commit writes the other copy on the swap edge and turns reads over to it,
  // then writes the first copy.
  reg read_copy_reg;  // the copy that ARM reads take
  reg [SELECT_COPIES-1:0] data_copy_reg;  // the copy that the last read took
  reg [IDX_W-1:0] meta_addr_reg;
  wire write_copy = !read_copy_reg;
  wire [META_W-1:0] meta_wdata = {
    len,
    psum,
    lsum,
    fixsum,
    fld_en,
    fld_kind,
    fld_off,
    fld_width,
    fld_scale,
    fld_limit,
    slot_en,
    slot_off,
    slot_value,
    trl_en,
    trl_off
  };
  wire [META_W-1:0] copy_rdata[0:1];
  wire [META_W-1:0] meta_rdata;

  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_meta
      wire copy_read = ord_meta_rd_en && read_copy_reg == copy[0];
      wire copy_write = write && write_copy == copy[0];

      mst_ram_sp #(
          .WIDTH(META_W),
          .DEPTH(TPL_COUNT)
      ) u_meta (
          .clk  (clk),
          .en   (copy_read || copy_write),
          .we   (copy_write),
          .addr (copy_write ? write_addr : ord_meta_rd_addr),
          .wdata(meta_wdata),
          .rdata(copy_rdata[copy])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) read_copy_reg <= 1'b0;
    else if (swap) read_copy_reg <= write_copy;
  end

  // COPY SELECT
  // The copy select is held in one flop per slice of the word, because a single flop driving
  // every output multiplexer made the outputs late. The flops also load during reset, so that
  // they agree from reset on.
  always @(posedge clk) begin
    if (rst || ord_meta_rd_en) data_copy_reg <= {SELECT_COPIES{read_copy_reg}};
  end

  genvar slice;
  generate
    for (slice = 0; slice < SELECT_COPIES; slice = slice + 1) begin : g_slice
      localparam integer LOW = slice * SELECT_SPAN;
      localparam integer HIGH = (LOW + SELECT_SPAN < META_W) ? LOW + SELECT_SPAN : META_W;

      assign meta_rdata[HIGH-1:LOW] = data_copy_reg[slice] ? copy_rdata[1][HIGH-1:LOW] :
          copy_rdata[0][HIGH-1:LOW];
    end
  endgenerate

  assign {tpl_meta_len,
          tpl_meta_psum,
          tpl_meta_lsum,
          tpl_meta_fixsum,
          tpl_meta_fld_en,
          tpl_meta_fld_kind,
          tpl_meta_fld_off,
          tpl_meta_fld_width,
          tpl_meta_fld_scale,
          tpl_meta_fld_limit,
          tpl_meta_slot_en,
          tpl_meta_slot_off,
          tpl_meta_slot_value,
          tpl_meta_trl_en,
          tpl_meta_trl_off} = meta_rdata;

  // VALID BIT
  // The bit is registered from the valid bits after the edge, so that the output leaves a flop.
  // An invalidation on the address edge is therefore seen, and so is a later change to the
  // template whose address is held. Only write_addr changes on an edge, so the late address
  // looks up the current bits and a compare with write_addr selects the new one.
  reg  meta_valid_reg;
  wire read_valid = ord_meta_rd_addr == write_addr ? write_valid_next : valid[ord_meta_rd_addr];
  wire held_valid = meta_addr_reg == write_addr ? write_valid_next : meta_valid_reg;

  always @(posedge clk) begin
    if (rst) meta_valid_reg <= 1'b0;
    else meta_valid_reg <= ord_meta_rd_en ? read_valid : held_valid;
  end

  always @(posedge clk) begin
    if (ord_meta_rd_en) meta_addr_reg <= ord_meta_rd_addr;
  end

  assign tpl_meta_valid = meta_valid_reg;

endmodule
