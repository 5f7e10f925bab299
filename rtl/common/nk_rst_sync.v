// ============================================================================
// nk_rst_sync.v : reset synchronizer, asynchronous assert
// ============================================================================

module nk_rst_sync (
  clk_i,
  rst_ni,
  rst_no
);

  localparam STAGES = 2;

  input  wire clk_i;
  input  wire rst_ni;
  output wire rst_no;

  reg [STAGES-1:0] sync_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

endmodule
