// ============================================================================
// nk_xlane_spare.v : lane map switch and spare takeover
// ============================================================================

module nk_xlane_spare (
    clk_i,
    rst_ni,
    map_req_i,
    map_copy_i,
    map_from_i,
    map_to_i,
    map_i,
    map_ack_o,
    fence_req_o,
    fence_ack_i,
    copy_valid_o,
    copy_ready_i,
    copy_from_o,
    copy_to_o,
    copy_done_i,
    lane_idle_i,
    lane_map_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  localparam IW = NK_LANE_IDX_W;

  localparam [2:0] SP_IDLE = 3'd0;
  localparam [2:0] SP_DRAIN = 3'd1;
  localparam [2:0] SP_COPY = 3'd2;
  localparam [2:0] SP_WAIT = 3'd3;
  localparam [2:0] SP_SWITCH = 3'd4;
  localparam [2:0] SP_SETTLE = 3'd5;
  localparam [2:0] SP_ACK = 3'd6;

  input wire clk_i;
  input wire rst_ni;
  input wire map_req_i;
  input wire map_copy_i;
  input wire [IW-1:0] map_from_i;
  input wire [IW-1:0] map_to_i;
  input wire [NK_LN_MAP_W-1:0] map_i;
  output reg map_ack_o;
  output reg fence_req_o;
  input wire fence_ack_i;
  output wire copy_valid_o;
  input wire copy_ready_i;
  output wire [IW-1:0] copy_from_o;
  output wire [IW-1:0] copy_to_o;
  input wire copy_done_i;
  input wire [NK_LANE_SLOTS-1:0] lane_idle_i;
  output reg [NK_LN_MAP_W-1:0] lane_map_o;

  // ---------------------------------------------------------------- request stage
  // The request and its fields arrive from the edge of the mesh and are
  // registered together. The fields are stable while the request is high.
  reg                   req_q;
  reg                   copy_q;
  reg [         IW-1:0] from_q;
  reg [         IW-1:0] to_q;
  reg [NK_LN_MAP_W-1:0] map_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q  <= 1'b0;
      copy_q <= 1'b0;
      from_q <= {IW{1'b0}};
      to_q   <= {IW{1'b0}};
      map_q  <= NK_LN_MAP_IDENTITY;
    end else begin
      req_q  <= map_req_i;
      copy_q <= map_copy_i;
      from_q <= map_from_i;
      to_q   <= map_to_i;
      map_q  <= map_i;
    end
  end

  // ---------------------------------------------------------------- sequence
  reg  [2:0] state_q;
  wire       all_idle = &lane_idle_i;

  assign copy_valid_o = (state_q == SP_COPY) && all_idle;
  assign copy_from_o  = from_q;
  assign copy_to_o    = to_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SP_IDLE;
      fence_req_o <= 1'b0;
      map_ack_o   <= 1'b0;
      lane_map_o  <= NK_LN_MAP_IDENTITY;
    end else begin
      case (state_q)
        SP_IDLE: begin
          if (req_q) begin
            state_q     <= SP_DRAIN;
            fence_req_o <= 1'b1;
          end
        end

        // nk_vseq accepts nothing more and answers once all it holds is done
        SP_DRAIN: begin
          if (fence_ack_i) begin
            state_q <= copy_q ? SP_COPY : SP_SWITCH;
          end
        end

        SP_COPY: begin
          if (copy_valid_o && copy_ready_i) begin
            state_q <= SP_WAIT;
          end
        end

        SP_WAIT: begin
          if (copy_done_i) begin
            state_q <= SP_SWITCH;
          end
        end

        SP_SWITCH: begin
          if (all_idle) begin
            state_q    <= SP_SETTLE;
            lane_map_o <= map_q;
          end
        end

        // The array holds lane_idle_o low until its copy of the map matches.
        // A lane test may also hold it low for the length of the test.
        SP_SETTLE: begin
          if (all_idle) begin
            state_q     <= SP_ACK;
            fence_req_o <= 1'b0;
            map_ack_o   <= 1'b1;
          end
        end

        SP_ACK: begin
          if (!req_q) begin
            state_q   <= SP_IDLE;
            map_ack_o <= 1'b0;
          end
        end

        default: begin
          state_q     <= SP_IDLE;
          fence_req_o <= 1'b0;
          map_ack_o   <= 1'b0;
        end
      endcase
    end
  end

endmodule
