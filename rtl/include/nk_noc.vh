// ============================================================================
// nk_noc.vh : flit, packet and node encodings of the mesh
// ============================================================================

// ---------------------------------------------------------------- node coordinates
// X holds the column plus one: 0 is the west edge (nk_axi), 5 the east edge.
localparam NK_NODE_X_W     = 3;
localparam NK_NODE_Y_W     = 2;
localparam NK_NODE_W       = 5;
localparam [2:0] NK_X_WEST = 3'd0;
localparam [2:0] NK_X_EAST = 3'd5;
localparam [1:0] NK_Y_PART = 2'd0;
localparam [1:0] NK_Y_LHM  = 2'd1;

// ---------------------------------------------------------------- router ports
localparam NK_RTR_PORTS    = 5;
localparam NK_PORT_LOCAL   = 0;
localparam NK_PORT_NORTH   = 1;
localparam NK_PORT_EAST    = 2;
localparam NK_PORT_SOUTH   = 3;
localparam NK_PORT_WEST    = 4;

// ---------------------------------------------------------------- virtual channels
localparam NK_VNETS        = 2;
localparam NK_VCS_PER_VNET = 2;
localparam NK_VCS          = 4;
localparam NK_VCID_W       = 2;
localparam NK_VC_DEPTH     = 4;
localparam NK_CREDIT_W     = 3;
localparam NK_VNET_REQ     = 1'b0;
localparam NK_VNET_RSP     = 1'b1;

// ---------------------------------------------------------------- flit
localparam NK_PAYLOAD_W    = 128;
localparam NK_AGE_W        = 6;
localparam NK_FLIT_W       = 143;

localparam NK_F_PAYLOAD_LSB = 0;
localparam NK_F_TYPE_LSB    = 128;
localparam NK_F_TYPE_W      = 2;
localparam NK_F_VNET        = 130;
localparam NK_F_VC          = 131;
localparam NK_F_DSTX_LSB    = 132;
localparam NK_F_DSTY_LSB    = 135;
localparam NK_F_AGE_LSB     = 137;

localparam [1:0] NK_FT_HEAD   = 2'd0;
localparam [1:0] NK_FT_BODY   = 2'd1;
localparam [1:0] NK_FT_TAIL   = 2'd2;
localparam [1:0] NK_FT_SINGLE = 2'd3;

// ---------------------------------------------------------------- packet header
// Bits 63:0 of a head or single flit, for requests and responses alike.
localparam NK_H_OP_LSB      = 0;
localparam NK_H_OP_W        = 4;
localparam NK_H_SIZE_LSB    = 4;
localparam NK_H_SIZE_W      = 3;
localparam NK_H_PART_LSB    = 7;
localparam NK_H_TAG_LSB     = 9;
localparam NK_H_TAG_W       = 4;
localparam NK_H_SRCX_LSB    = 13;
localparam NK_H_SRCY_LSB    = 16;
localparam NK_H_ADDR_LSB    = 18;
localparam NK_H_STATUS_LSB  = 18;
localparam NK_H_STATUS_W    = 2;
localparam NK_H_DATA_LSB    = 64;

// ---------------------------------------------------------------- response opcodes
localparam [3:0] NK_RSP_DATA = 4'd0;
localparam [3:0] NK_RSP_ACK  = 4'd1;

// ---------------------------------------------------------------- tracker
localparam NK_TRACKER      = 16;
localparam NK_TAG_W        = 4;
