module brc_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // disable iff samples the asynchronous reset in the clock domain
  // verilator lint_off SYNCASYNCNET

  // occupancy as seen at the ports
  int occupancy;
  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= 0;
    end else begin
      occupancy <= occupancy + int'(push) - int'(pop);
    end
  end

  a_occupancy_range :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy >= 0 && occupancy <= DEPTH)
  else $error("fifo occupancy %0d outside 0..%0d", occupancy, DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> occupancy < DEPTH)
  else $error("fifo ready with occupancy %0d of %0d", occupancy, DEPTH);

  // ready comes from a flop that leaves reset low, so T0 is exempt
  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && occupancy < DEPTH |-> in_ready)
  else $error("fifo not ready with occupancy %0d of %0d", occupancy, DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (occupancy > 0))
  else $error("fifo valid %0b with occupancy %0d", out_valid, occupancy);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("fifo output changed before it was taken");

  // first word falls through into the output register in one cycle
  a_fall_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && (occupancy == 0 || (occupancy == 1 && pop)) |=> out_valid && out_data == $past(in_data))
  else $error("fifo first word not offered in the next cycle");

  // reference copy of the contents, every item checked in write order
  logic [WIDTH-1:0] ref_data[DEPTH];
  int ref_head;
  int ref_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_head <= 0;
      ref_tail <= 0;
    end else begin
      if (push) begin
        ref_data[ref_tail] <= in_data;
        ref_tail <= (ref_tail + 1) % DEPTH;
      end
      if (pop) begin
        ref_head <= (ref_head + 1) % DEPTH;
      end
    end
  end

  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == ref_data[ref_head])
  else $error("fifo offers %h, oldest unread item is %h", out_data, ref_data[ref_head]);

  c_full : cover property (@(posedge clk) disable iff (!rst_n) occupancy == DEPTH);
  c_push_pop_full : cover property (@(posedge clk) disable iff (!rst_n) occupancy == DEPTH && pop);

endmodule
