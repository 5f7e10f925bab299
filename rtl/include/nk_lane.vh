// ============================================================================
// nk_lane.vh : lane operation codes and issue fields
// ============================================================================

// ---------------------------------------------------------------- element widths
localparam NK_SEW_W          = 2;
localparam [1:0] NK_SEW_8    = 2'd0;
localparam [1:0] NK_SEW_16   = 2'd1;
localparam [1:0] NK_SEW_32   = 2'd2;
localparam [1:0] NK_SEW_64   = 2'd3;

// ---------------------------------------------------------------- rounding modes
localparam NK_VXRM_W         = 2;
localparam [1:0] NK_VXRM_RNU = 2'd0;
localparam [1:0] NK_VXRM_RNE = 2'd1;
localparam [1:0] NK_VXRM_RDN = 2'd2;
localparam [1:0] NK_VXRM_ROD = 2'd3;

// ---------------------------------------------------------------- lane geometry
localparam NK_LN_TAG_W       = 2;
localparam NK_LN_MIDX_W      = 7;
localparam NK_LN_PART_W      = 3;
localparam NK_LN_MASK_BITS   = 128;
localparam NK_LN_UQ_DEPTH    = 2;
localparam NK_LN_XQ_DEPTH    = 2;
localparam NK_LN_AWQ_DEPTH   = 8;
localparam NK_LN_MWQ_DEPTH   = 4;
localparam NK_LN_LSQ_DEPTH   = 4;
localparam NK_LN_MAP_W       = 12;
localparam [11:0] NK_LN_MAP_IDENTITY = 12'b011_010_001_000;

// ---------------------------------------------------------------- element range of one word
// Element k of the word is in the body when LO <= k < HI, both clamped to 0..64.
localparam NK_LN_BOUND_W     = 7;
localparam NK_LN_R_LO        = 0;
localparam NK_LN_R_HI        = 7;
localparam NK_LN_RANGE_W     = 14;

// ---------------------------------------------------------------- ALU queue entry in the lane
localparam NK_LN_A_OP        = 0;
localparam NK_LN_A_SEW       = 7;
localparam NK_LN_A_VXRM      = 9;
localparam NK_LN_A_VD        = 11;
localparam NK_LN_A_VM        = 17;
localparam NK_LN_A_PART      = 18;
localparam NK_LN_A_FIRST     = 21;
localparam NK_LN_A_LAST      = 22;
localparam NK_LN_A_MIDX      = 23;
localparam NK_LN_A_EN        = 30;
localparam NK_LN_A_V0        = 38;
localparam NK_LN_A_RANGE     = 46;
localparam NK_LN_AQ_W        = 60;

// ---------------------------------------------------------------- MAC queue entry in the lane
localparam NK_LN_M_OP        = 0;
localparam NK_LN_M_SEW       = 7;
localparam NK_LN_M_VXRM      = 9;
localparam NK_LN_M_VD        = 11;
localparam NK_LN_M_EN        = 17;
localparam NK_LN_MQ_W        = 25;

// ---------------------------------------------------------------- ALU and MAC micro-operation
localparam NK_LN_OP_W        = 7;
localparam NK_LN_U_SCALAR    = 0;
localparam NK_LN_U_OP        = 64;
localparam NK_LN_U_SEW       = 71;
localparam NK_LN_U_VXRM      = 73;
localparam NK_LN_U_TAG       = 75;
localparam NK_LN_U_VD        = 77;
localparam NK_LN_U_VS1       = 83;
localparam NK_LN_U_VS2       = 89;
localparam NK_LN_U_ASCALAR   = 95;
localparam NK_LN_U_VM        = 96;
localparam NK_LN_U_PART      = 97;
localparam NK_LN_U_FIRST     = 100;
localparam NK_LN_U_LAST      = 101;
localparam NK_LN_U_MIDX      = 102;
localparam NK_LN_U_VSTART    = 109;
localparam NK_LN_U_VL        = 118;
localparam NK_LN_U_SCR_OLD   = 128;
localparam NK_LN_U_SCR_V0    = 129;
localparam NK_LN_UOP_W       = 130;

// ---------------------------------------------------------------- cross-lane micro-operation
localparam NK_XL_OP_W        = 5;
localparam NK_XL_SHIFT_W     = 5;
localparam NK_XL_U_SCALAR    = 0;
localparam NK_XL_U_OP        = 64;
localparam NK_XL_U_SEW       = 69;
localparam NK_XL_U_SEW_TO    = 71;
localparam NK_XL_U_TAG       = 73;
localparam NK_XL_U_VD        = 75;
localparam NK_XL_U_VS1       = 81;
localparam NK_XL_U_VS2       = 87;
localparam NK_XL_U_S1V       = 93;
localparam NK_XL_U_S2V       = 94;
localparam NK_XL_U_VM        = 95;
localparam NK_XL_U_FIRST     = 96;
localparam NK_XL_U_SHIFT     = 97;
localparam NK_XL_U_INS       = 102;
localparam NK_XL_U_INS_POS   = 103;
localparam NK_XL_U_MIDX      = 108;
localparam NK_XL_U_VSTART    = 115;
localparam NK_XL_U_VL        = 124;
localparam NK_XL_U_MASK      = 134;
localparam NK_XL_U_MASK_TO   = 135;
localparam NK_XL_U_SCR       = 136;
localparam NK_XL_UOP_W       = 137;

// ---------------------------------------------------------------- test pattern, lane fields of the control word
localparam NK_PAT_OP         = 0;
localparam NK_PAT_UNIT       = 7;
localparam NK_PAT_SEW        = 8;
localparam NK_PAT_VXRM       = 10;
localparam NK_PAT_SAT        = 17;
localparam NK_PAT_PART       = 18;
localparam NK_PAT_MASK       = 24;
localparam NK_PAT_CTRL_W     = 32;

// ---------------------------------------------------------------- test pattern, position word F
localparam NK_PAT_F_EN       = 0;
localparam NK_PAT_F_VM       = 8;
localparam NK_PAT_F_MIDX     = 9;
localparam NK_PAT_F_LANE     = 16;
localparam NK_PAT_F_LO       = 18;
localparam NK_PAT_F_HI       = 25;
localparam NK_PAT_F_W        = 32;

// ---------------------------------------------------------------- lane test
localparam NK_LN_IDLE_W      = 8;
localparam NK_LN_CLOCK_WAIT  = 32;
localparam NK_LN_CAPTURE_WAIT = 32;
localparam NK_LN_SETTLE      = 2;

// ---------------------------------------------------------------- ALU operations
localparam [6:0] NK_ALU_ADD      = 7'd0;
localparam [6:0] NK_ALU_SUB      = 7'd1;
localparam [6:0] NK_ALU_RSUB     = 7'd2;
localparam [6:0] NK_ALU_ADC      = 7'd3;
localparam [6:0] NK_ALU_SBC      = 7'd4;
localparam [6:0] NK_ALU_MADC     = 7'd5;
localparam [6:0] NK_ALU_MSBC     = 7'd6;
localparam [6:0] NK_ALU_AND      = 7'd7;
localparam [6:0] NK_ALU_OR       = 7'd8;
localparam [6:0] NK_ALU_XOR      = 7'd9;
localparam [6:0] NK_ALU_SLL      = 7'd10;
localparam [6:0] NK_ALU_SRL      = 7'd11;
localparam [6:0] NK_ALU_SRA      = 7'd12;
localparam [6:0] NK_ALU_MINU     = 7'd13;
localparam [6:0] NK_ALU_MIN      = 7'd14;
localparam [6:0] NK_ALU_MAXU     = 7'd15;
localparam [6:0] NK_ALU_MAX      = 7'd16;
localparam [6:0] NK_ALU_MERGE    = 7'd17;
localparam [6:0] NK_ALU_MV       = 7'd18;
localparam [6:0] NK_ALU_ID       = 7'd19;
localparam [6:0] NK_ALU_SEQ      = 7'd20;
localparam [6:0] NK_ALU_SNE      = 7'd21;
localparam [6:0] NK_ALU_SLTU     = 7'd22;
localparam [6:0] NK_ALU_SLT      = 7'd23;
localparam [6:0] NK_ALU_SLEU     = 7'd24;
localparam [6:0] NK_ALU_SLE      = 7'd25;
localparam [6:0] NK_ALU_SGTU     = 7'd26;
localparam [6:0] NK_ALU_SGT      = 7'd27;
localparam [6:0] NK_ALU_WADDU    = 7'd28;
localparam [6:0] NK_ALU_WADD     = 7'd29;
localparam [6:0] NK_ALU_WSUBU    = 7'd30;
localparam [6:0] NK_ALU_WSUB     = 7'd31;
localparam [6:0] NK_ALU_WADDUW   = 7'd32;
localparam [6:0] NK_ALU_WADDW    = 7'd33;
localparam [6:0] NK_ALU_WSUBUW   = 7'd34;
localparam [6:0] NK_ALU_WSUBW    = 7'd35;
localparam [6:0] NK_ALU_ZEXT2    = 7'd36;
localparam [6:0] NK_ALU_ZEXT4    = 7'd37;
localparam [6:0] NK_ALU_ZEXT8    = 7'd38;
localparam [6:0] NK_ALU_SEXT2    = 7'd39;
localparam [6:0] NK_ALU_SEXT4    = 7'd40;
localparam [6:0] NK_ALU_SEXT8    = 7'd41;
localparam [6:0] NK_ALU_NSRL     = 7'd42;
localparam [6:0] NK_ALU_NSRA     = 7'd43;
localparam [6:0] NK_ALU_SADDU    = 7'd44;
localparam [6:0] NK_ALU_SADD     = 7'd45;
localparam [6:0] NK_ALU_SSUBU    = 7'd46;
localparam [6:0] NK_ALU_SSUB     = 7'd47;
localparam [6:0] NK_ALU_AADDU    = 7'd48;
localparam [6:0] NK_ALU_AADD     = 7'd49;
localparam [6:0] NK_ALU_ASUBU    = 7'd50;
localparam [6:0] NK_ALU_ASUB     = 7'd51;
localparam [6:0] NK_ALU_SSRL     = 7'd52;
localparam [6:0] NK_ALU_SSRA     = 7'd53;
localparam [6:0] NK_ALU_NCLIPU   = 7'd54;
localparam [6:0] NK_ALU_NCLIP    = 7'd55;
localparam [6:0] NK_ALU_DIVU     = 7'd56;
localparam [6:0] NK_ALU_DIV      = 7'd57;
localparam [6:0] NK_ALU_REMU     = 7'd58;
localparam [6:0] NK_ALU_REM      = 7'd59;
localparam [6:0] NK_ALU_MAND     = 7'd64;
localparam [6:0] NK_ALU_MNAND    = 7'd65;
localparam [6:0] NK_ALU_MANDN    = 7'd66;
localparam [6:0] NK_ALU_MXOR     = 7'd67;
localparam [6:0] NK_ALU_MOR      = 7'd68;
localparam [6:0] NK_ALU_MNOR     = 7'd69;
localparam [6:0] NK_ALU_MORN     = 7'd70;
localparam [6:0] NK_ALU_MXNOR    = 7'd71;
localparam [6:0] NK_ALU_REDSUM   = 7'd80;
localparam [6:0] NK_ALU_REDAND   = 7'd81;
localparam [6:0] NK_ALU_REDOR    = 7'd82;
localparam [6:0] NK_ALU_REDXOR   = 7'd83;
localparam [6:0] NK_ALU_REDMINU  = 7'd84;
localparam [6:0] NK_ALU_REDMIN   = 7'd85;
localparam [6:0] NK_ALU_REDMAXU  = 7'd86;
localparam [6:0] NK_ALU_REDMAX   = 7'd87;
localparam [6:0] NK_ALU_WREDSUMU = 7'd88;
localparam [6:0] NK_ALU_WREDSUM  = 7'd89;

// ---------------------------------------------------------------- MAC operations
localparam [6:0] NK_MAC_MUL      = 7'd0;
localparam [6:0] NK_MAC_MULH     = 7'd1;
localparam [6:0] NK_MAC_MULHU    = 7'd2;
localparam [6:0] NK_MAC_MULHSU   = 7'd3;
localparam [6:0] NK_MAC_MACC     = 7'd4;
localparam [6:0] NK_MAC_NMSAC    = 7'd5;
localparam [6:0] NK_MAC_MADD     = 7'd6;
localparam [6:0] NK_MAC_NMSUB    = 7'd7;
localparam [6:0] NK_MAC_WMULU    = 7'd8;
localparam [6:0] NK_MAC_WMUL     = 7'd9;
localparam [6:0] NK_MAC_WMULSU   = 7'd10;
localparam [6:0] NK_MAC_WMACCU   = 7'd11;
localparam [6:0] NK_MAC_WMACC    = 7'd12;
localparam [6:0] NK_MAC_WMACCSU  = 7'd13;
localparam [6:0] NK_MAC_WMACCUS  = 7'd14;
localparam [6:0] NK_MAC_SMUL     = 7'd15;

// ---------------------------------------------------------------- cross-lane operations
localparam [4:0] NK_XL_SLIDE     = 5'd0;
localparam [4:0] NK_XL_RESHUF    = 5'd1;
localparam [4:0] NK_XL_MVXS      = 5'd2;
localparam [4:0] NK_XL_CPOP      = 5'd3;
localparam [4:0] NK_XL_FIRST     = 5'd4;
localparam [4:0] NK_XL_MSBF      = 5'd5;
localparam [4:0] NK_XL_MSIF      = 5'd6;
localparam [4:0] NK_XL_MSOF      = 5'd7;
localparam [4:0] NK_XL_IOTA      = 5'd8;
localparam [4:0] NK_XL_COPY      = 5'd9;
localparam [4:0] NK_XL_REDSUM    = 5'd16;
localparam [4:0] NK_XL_REDAND    = 5'd17;
localparam [4:0] NK_XL_REDOR     = 5'd18;
localparam [4:0] NK_XL_REDXOR    = 5'd19;
localparam [4:0] NK_XL_REDMINU   = 5'd20;
localparam [4:0] NK_XL_REDMIN    = 5'd21;
localparam [4:0] NK_XL_REDMAXU   = 5'd22;
localparam [4:0] NK_XL_REDMAX    = 5'd23;
