module brc_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output reg              in_ready,
    input  wire [WIDTH-1:0] in_data,
    output reg              out_valid,
    input  wire             out_ready,
    output reg  [WIDTH-1:0] out_data
);

  // the output register is one of the DEPTH entries, the array holds the rest
  localparam integer STORE_DEPTH = DEPTH - 1;
  localparam integer STORE_LAST = STORE_DEPTH - 1;
  localparam integer PTR_W = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer DEPTH_INT = DEPTH;
  localparam [PTR_W-1:0] PTR_LAST = STORE_LAST[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH_INT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  reg [WIDTH-1:0] store_mem[0:STORE_DEPTH-1];
  reg [PTR_W-1:0] store_rd_ptr;
  reg [PTR_W-1:0] store_wr_ptr;
  reg [COUNT_W-1:0] store_count;
  reg [COUNT_W-1:0] fifo_count;

  wire push = in_valid & in_ready;
  wire pop = out_valid & out_ready;
  wire store_empty = (store_count == {COUNT_W{1'b0}});

  // output register refill, from the array first, else straight from the input
  wire out_load = ~out_valid | pop;
  wire out_from_store = out_load & ~store_empty;
  wire out_from_input = out_load & store_empty & push;
  wire store_push = push & ~out_from_input;

  wire [COUNT_W-1:0] fifo_count_next = fifo_count + (push ? COUNT_ONE : {COUNT_W{1'b0}})
                                       - (pop ? COUNT_ONE : {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data  <= {WIDTH{1'b0}};
    end else if (out_from_store) begin
      out_valid <= 1'b1;
      out_data  <= store_mem[store_rd_ptr];
    end else if (out_from_input) begin
      out_valid <= 1'b1;
      out_data  <= in_data;
    end else if (pop) begin
      out_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (store_push) begin
      store_mem[store_wr_ptr] <= in_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_rd_ptr <= {PTR_W{1'b0}};
      store_wr_ptr <= {PTR_W{1'b0}};
      store_count  <= {COUNT_W{1'b0}};
    end else begin
      if (out_from_store) begin
        store_rd_ptr <= (store_rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : store_rd_ptr + PTR_ONE;
      end
      if (store_push) begin
        store_wr_ptr <= (store_wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : store_wr_ptr + PTR_ONE;
      end
      if (store_push & ~out_from_store) begin
        store_count <= store_count + COUNT_ONE;
      end else if (out_from_store & ~store_push) begin
        store_count <= store_count - COUNT_ONE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count <= {COUNT_W{1'b0}};
      in_ready   <= 1'b0;
    end else begin
      fifo_count <= fifo_count_next;
      in_ready   <= (fifo_count_next != COUNT_FULL);
    end
  end

endmodule
