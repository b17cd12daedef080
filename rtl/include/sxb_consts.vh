// Fixed widths of the external encodings and the header lane

localparam TDEST_IN_W = 9;
localparam TUSER_IN_W = 3;
localparam TDEST_OUT_W = 8;
localparam TUSER_OUT_W = 4;
localparam NUM_GROUPS = 256;
localparam GROUP_W = 8;
localparam WEIGHT_W = 8;
localparam CLASS_W = 3;
localparam LEN_W = 9;
localparam MAX_CLASSES = 8;
localparam DROP_RSN_W = 4;
localparam ECC_MEM_W = 3;
localparam ECC_ADDR_W = 11;
localparam ECC_CNT_W = 3;

// Header lane fields
localparam HDR_SRC_LSB = 0;
localparam HDR_SRC_W = 8;
localparam HDR_CLASS_LSB = 8;
localparam HDR_CLASS_W = 3;
localparam HDR_MC_BIT = 11;
localparam HDR_FIRST_BIT = 12;
localparam HDR_LAST_BIT = 13;
localparam HDR_BYTES_LSB = 14;
localparam HDR_BYTES_W = 10;
localparam HDR_LEN_LSB = 24;
localparam HDR_LEN_W = 9;
localparam HDR_DEST_LSB = 33;
localparam HDR_DEST_W = 8;
localparam HDR_ERR_BIT = 41;
localparam HDR_W = 42;

// Ingress drop reasons, also the statistics counter index of each
localparam DROP_NONE = 4'd0;
localparam DROP_RUNT = 4'd2;
localparam DROP_GIANT = 4'd3;
localparam DROP_KEEP = 4'd4;
localparam DROP_DEST = 4'd5;
localparam DROP_CLASS = 4'd6;
localparam DROP_THRESH = 4'd7;
localparam DROP_NOBUF = 4'd8;
localparam DROP_DISABLED = 4'd9;

// Memories named in ECC logs
localparam ECC_MEM_DATA = 3'd0;
localparam ECC_MEM_LINK = 3'd1;
localparam ECC_MEM_HDR = 3'd2;
localparam ECC_MEM_PKT = 3'd3;
localparam ECC_MEM_MC = 3'd4;
