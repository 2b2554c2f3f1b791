module brc_ram_1rw #(
    parameter WORDS  = 4096,
    parameter WIDTH  = 130,
    parameter ADDR_W = $clog2(WORDS)
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // rdata is valid in the cycle after a read (ce without we). It is not
  // defined after a write or an idle cycle.

`ifdef BRC_ASAP7_MACROS

  // fakeram7_2048x39 tiles in DEEP rows of WIDE macros. WORDS must be a
  // multiple of 2048. The spare top bits of the last column are written as
  // zero.
  localparam TILE_WORDS = 2048;
  localparam TILE_WIDTH = 39;
  localparam TILE_ADDR_W = 11;
  localparam DEEP = WORDS / TILE_WORDS;
  localparam WIDE = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam PAD_W = WIDE * TILE_WIDTH;
  localparam ROW_SEL_W = (DEEP > 1) ? $clog2(DEEP) : 1;

  wire [    PAD_W-1:0] wdata_pad;
  wire [    PAD_W-1:0] tile_rdata[0:DEEP-1];
  wire [ROW_SEL_W-1:0] row_sel;
  reg  [ROW_SEL_W-1:0] row_sel_q;

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign wdata_pad = wdata;
    end

    if (DEEP > 1) begin : g_deep
      assign row_sel = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_single
      assign row_sel = 1'b0;
    end
  endgenerate

  // output row of the last read
  always @(posedge clk) begin
    if (ce && !we) begin
      row_sel_q <= row_sel;
    end
  end

  genvar row;
  genvar col;
  generate
    for (row = 0; row < DEEP; row = row + 1) begin : g_row
      localparam [ROW_SEL_W-1:0] ROW_ID = row;

      for (col = 0; col < WIDE; col = col + 1) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk   (clk),
            .ce_in (ce && (row_sel == ROW_ID)),
            .we_in (we),
            .addr_in(addr[TILE_ADDR_W-1:0]),
            .wd_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  endgenerate

  assign rdata = tile_rdata[row_sel_q][WIDTH-1:0];

`else

  reg [WIDTH-1:0] mem   [0:WORDS-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_q <= mem[addr];
      end
    end
  end

  assign rdata = rdata_q;

`endif

endmodule
