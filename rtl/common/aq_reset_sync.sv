// Reset synchronizer

module aq_reset_sync #(
    parameter bit ASYNC_ASSERT = 1'b0,
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              i_rst_n,
    output logic [COPIES-1:0] o_rst_n
);

  logic first_r;
  logic [COPIES-1:0] last_r;

  // The TAP reset must act with TCK stopped, so that variant asserts
  // asynchronously and releases on the clock. The engine reset is fully
  // synchronous, as the house style requires.
  if (ASYNC_ASSERT) begin : g_async
    always_ff @(posedge clk or negedge i_rst_n) begin
      if (!i_rst_n) begin
        first_r <= 1'b0;
      end else begin
        first_r <= 1'b1;
      end
    end

    // One last stage per reset domain, kept through synthesis, which would
    // otherwise merge the equal flops back into one driver of every load.
    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk or negedge i_rst_n) begin
        if (!i_rst_n) begin
          last_r[copy] <= 1'b0;
        end else begin
          last_r[copy] <= first_r;
        end
      end
    end
  end else begin : g_sync
    always_ff @(posedge clk) begin
      if (!i_rst_n) begin
        first_r <= 1'b0;
      end else begin
        first_r <= 1'b1;
      end
    end

    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk) begin
        if (!i_rst_n) begin
          last_r[copy] <= 1'b0;
        end else begin
          last_r[copy] <= first_r;
        end
      end
    end
  end

  assign o_rst_n = last_r;

`ifndef SYNTHESIS
  a_copies_equal :
  assert property (@(posedge clk) (last_r == '0) || (&last_r));
`endif

endmodule
