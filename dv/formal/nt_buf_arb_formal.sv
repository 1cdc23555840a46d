module nt_buf_arb_formal #(
    parameter int N = 17
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req
);

  localparam int WAIT_W = $clog2(N + 1);

  logic [N-1:0] grant;

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  nt_buf_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(1'b1),
      .grant  (grant)
  );

  // cycles each request has been offered without a grant
  logic [N-1:0][WAIT_W-1:0] wait_q;
  logic [N-1:0]             held_q;

  for (genvar i = 0; i < N; i++) begin : g_req
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_q[i] <= '0;
        held_q[i] <= 1'b0;
      end else begin
        held_q[i] <= req[i] && !grant[i];
        if (req[i] && !grant[i]) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end else begin
          wait_q[i] <= '0;
        end
      end
    end

    // a cell offered stays offered until its grant
    always_comb begin
      if (rst_n && held_q[i]) begin
        assume (req[i]);
      end
    end

    // granted within N - 1 cycles of waiting, and only when asked
    always_comb begin
      if (rst_n) begin
        assert (wait_q[i] <= WAIT_W'(N - 1));
        assert (!grant[i] || req[i]);
      end
    end
  end

  // one grant a cycle whenever a cell is offered
  always_comb begin
    if (rst_n) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((req == '0) || (grant != '0));
    end
  end

endmodule
