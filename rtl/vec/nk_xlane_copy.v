// ============================================================================
// nk_xlane_copy.v : whole VRF slice copy between two slots
// ============================================================================

module nk_xlane_copy (
    clk_i,
    rst_ni,
    copy_valid_i,
    copy_ready_o,
    copy_from_i,
    copy_to_i,
    copy_done_o,
    xl_valid_i,
    xl_ready_o,
    xl_uop_i,
    xl_open_o,
    xl_done_o,
    eng_valid_o,
    eng_ready_i,
    eng_uop_o,
    eng_done_i,
    eng_idle_i,
    idle_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  localparam IW = NK_LANE_IDX_W;
  localparam AW = NK_VRF_ADDR_W;

  localparam [1:0] CP_IDLE = 2'd0;
  localparam [1:0] CP_WAIT = 2'd1;
  localparam [1:0] CP_RUN = 2'd2;

  input wire clk_i;
  input wire rst_ni;
  input wire copy_valid_i;
  output wire copy_ready_o;
  input wire [IW-1:0] copy_from_i;
  input wire [IW-1:0] copy_to_i;
  output reg copy_done_o;
  input wire xl_valid_i;
  output wire xl_ready_o;
  input wire [NK_XL_UOP_W-1:0] xl_uop_i;
  output wire xl_open_o;
  output wire xl_done_o;
  output wire eng_valid_o;
  input wire eng_ready_i;
  output reg [NK_XL_UOP_W-1:0] eng_uop_o;
  input wire eng_done_i;
  input wire eng_idle_i;
  output wire idle_o;

  reg [1:0] state_q;
  reg copy_ready_q;
  reg [IW-1:0] from_q;
  reg [IW-1:0] to_q;
  reg [AW:0] issued_q;
  reg [AW:0] written_q;

  // ---------------------------------------------------------------- accept and wait
  // The copy starts once the engine has finished everything it took before,
  // whose dones still leave on xl_done_o. From then on every engine done is
  // a copied word and is counted here instead. A micro-operation that the
  // cross-lane port took with the copy can still be waiting in the port's
  // register, so it goes to the engine during the wait, and the copy starts
  // only with that register empty.
  wire running = (state_q == CP_RUN);
  wire issue = running && !issued_q[AW];
  wire last_done = running && eng_done_i && (written_q == NK_VRF_WORDS - 1);
  wire idle_next = ((state_q == CP_IDLE) && !copy_valid_i) || last_done;

  assign copy_ready_o = copy_ready_q;
  assign xl_open_o    = idle_next;
  assign xl_ready_o   = !running && eng_ready_i;
  assign eng_valid_o  = running ? issue : xl_valid_i;
  assign xl_done_o    = eng_done_i && !running;
  assign idle_o       = (state_q == CP_IDLE);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CP_IDLE;
      copy_ready_q <= 1'b0;
      from_q       <= {IW{1'b0}};
      to_q         <= {IW{1'b0}};
      issued_q     <= {(AW + 1) {1'b0}};
      written_q    <= {(AW + 1) {1'b0}};
      copy_done_o  <= 1'b0;
    end else begin
      copy_done_o  <= last_done;
      copy_ready_q <= idle_next;
      case (state_q)
        CP_IDLE: begin
          if (copy_valid_i) begin
            state_q <= CP_WAIT;
            from_q  <= copy_from_i;
            to_q    <= copy_to_i;
          end
        end
        CP_WAIT: begin
          if (eng_idle_i && !xl_valid_i) begin
            state_q   <= CP_RUN;
            issued_q  <= {(AW + 1) {1'b0}};
            written_q <= {(AW + 1) {1'b0}};
          end
        end
        default: begin
          if (issue && eng_ready_i) begin
            issued_q <= issued_q + 1'b1;
          end
          if (eng_done_i) begin
            written_q <= written_q + 1'b1;
          end
          if (last_done) begin
            state_q <= CP_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- copy micro-operations
  // One NK_XL_COPY per word, with the physical slots in its scalar field.
  // The other fields are zero. xl_uop_i is not valid during a copy and can
  // hold a stale scratch bit, which would send every copied word to the
  // scratch words.
  always @* begin
    eng_uop_o = xl_uop_i;
    if (running) begin
      eng_uop_o = {NK_XL_UOP_W{1'b0}};
      eng_uop_o[NK_XL_U_OP+:NK_XL_OP_W] = NK_XL_COPY;
      eng_uop_o[NK_XL_U_VD+:AW] = issued_q[AW-1:0];
      eng_uop_o[NK_XL_U_SCALAR+:IW] = from_q;
      eng_uop_o[NK_XL_U_SCALAR+4+:IW] = to_q;
    end
  end

endmodule
