// Synchronous FIFO of any packed type with a registered full and count.
module tls_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             push_i,
    input  T                 push_data_i,
    output logic             full_o,
    input  logic             pop_i,
    output T                 pop_data_o,
    output logic             empty_o,
    output logic [CNT_W-1:0] count_o
);

  T mem_q[DEPTH];
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic push_fire;
  logic pop_fire;

  assign push_fire = push_i && !full_o;
  assign pop_fire = pop_i && !empty_o;
  assign full_o = (count_q == CNT_W'(DEPTH));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign pop_data_o = mem_q[rd_ptr_q];

  // POINTERS
  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_fire) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop_fire) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (push_fire && !pop_fire) begin
        count_q <= count_q + 1'b1;
      end else if (pop_fire && !push_fire) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_fire) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o || pop_i)
  else $error("tls_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("tls_fifo: pop from an empty FIFO");

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);
`endif

endmodule
