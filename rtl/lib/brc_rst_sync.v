module brc_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  // two named flops rather than a vector, so that lint sees the second one as a pure reset net
  reg sync_first;
  reg sync_second;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_first  <= 1'b0;
      sync_second <= 1'b0;
    end else begin
      sync_first  <= 1'b1;
      sync_second <= sync_first;
    end
  end

  assign rst_n_out = sync_second;

endmodule
