module brc_regfile_1r1w #(
    parameter WORDS  = 4096,
    parameter WIDTH  = 4,
    parameter ADDR_W = $clog2(WORDS)
) (
    input  wire              clk,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [ WIDTH-1:0] wmask
);

  // rdata is valid in the cycle after ren. A read and a write of one word at
  // the same edge return the contents before the write (read-first), so a
  // write is seen by reads from the next edge on.

`ifdef BRC_ASAP7_MACROS

  // fakeregfile_128x64 macros. PACK words share one 64-bit macro row and
  // the bit mask confines a write to its own word. WIDTH must divide 64 and
  // WORDS must be a multiple of 128 * PACK, with more than one word per row
  // or more than one macro.
  localparam MACRO_WORDS = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = 7;
  localparam PACK = MACRO_WIDTH / WIDTH;
  localparam DEEP = WORDS / (PACK * MACRO_WORDS);
  localparam FIELD_W = $clog2(PACK);
  localparam TILE_W = $clog2(DEEP);
  localparam SEL_W = FIELD_W + TILE_W;

  wire [    MACRO_ADDR_W-1:0] raddr_row;
  wire [    MACRO_ADDR_W-1:0] waddr_row;
  wire [           SEL_W-1:0] rsel;
  reg  [           SEL_W-1:0] rsel_q;
  wire [     MACRO_WIDTH-1:0] wdata_row;
  wire [     MACRO_WIDTH-1:0] wmask_row;
  wire [DEEP*MACRO_WIDTH-1:0] tile_rdata;
  wire [           WIDTH-1:0] word_rdata [0:DEEP*PACK-1];

  // word select: tile bits above the macro row, field bits below it
  generate
    if (TILE_W > 0 && FIELD_W > 0) begin : g_tile_field
      assign rsel = {raddr[ADDR_W-1:FIELD_W+MACRO_ADDR_W], raddr[FIELD_W-1:0]};
    end else if (FIELD_W > 0) begin : g_field
      assign rsel = raddr[FIELD_W-1:0];
    end else begin : g_tile
      assign rsel = raddr[ADDR_W-1:MACRO_ADDR_W];
    end
  endgenerate

  // write mask confined to the addressed word of the row
  genvar field;
  generate
    if (FIELD_W > 0) begin : g_mask
      for (field = 0; field < PACK; field = field + 1) begin : g_word_mask
        localparam [FIELD_W-1:0] FIELD_ID = field;
        assign wmask_row[field*WIDTH+:WIDTH] =
            (waddr[FIELD_W-1:0] == FIELD_ID) ? wmask : {WIDTH{1'b0}};
      end
    end else begin : g_full
      assign wmask_row = wmask;
    end
  endgenerate

  assign raddr_row = raddr[FIELD_W+:MACRO_ADDR_W];
  assign waddr_row = waddr[FIELD_W+:MACRO_ADDR_W];
  assign wdata_row = {PACK{wdata}};

  always @(posedge clk) begin
    if (ren) begin
      rsel_q <= rsel;
    end
  end

  genvar tile;
  genvar word;
  generate
    for (tile = 0; tile < DEEP; tile = tile + 1) begin : g_macro
      wire rtile_hit;
      wire wtile_hit;

      if (TILE_W > 0) begin : g_sel
        localparam [TILE_W-1:0] TILE_ID = tile;
        assign rtile_hit = (raddr[ADDR_W-1-:TILE_W] == TILE_ID);
        assign wtile_hit = (waddr[ADDR_W-1-:TILE_W] == TILE_ID);
      end else begin : g_one
        assign rtile_hit = 1'b1;
        assign wtile_hit = 1'b1;
      end

      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (ren && rtile_hit),
          .wen_in   (wen && wtile_hit),
          .raddr_in (raddr_row),
          .waddr_in (waddr_row),
          .wdata_in (wdata_row),
          .wmask_in (wmask_row),
          .rdata_out(tile_rdata[tile*MACRO_WIDTH+:MACRO_WIDTH])
      );

      for (word = 0; word < PACK; word = word + 1) begin : g_word
        assign word_rdata[tile*PACK+word] = tile_rdata[(tile*PACK+word)*WIDTH+:WIDTH];
      end
    end
  endgenerate

  assign rdata = word_rdata[rsel_q];

`else

  reg     [WIDTH-1:0] mem       [0:WORDS-1];
  reg     [WIDTH-1:0] rdata_q;
  integer             bit_index;

  always @(posedge clk) begin
    if (ren) begin
      rdata_q <= mem[raddr];
    end
    if (wen) begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        if (wmask[bit_index]) begin
          mem[waddr][bit_index] <= wdata[bit_index];
        end
      end
    end
  end

  assign rdata = rdata_q;

`endif

endmodule
