// Register offsets and fields, byte addresses on PADDR

localparam REG_ID = 16'h0000;
localparam REG_CONFIG0 = 16'h0004;
localparam REG_CONFIG1 = 16'h0008;
localparam REG_CONFIG2 = 16'h000C;
localparam REG_CTRL = 16'h0010;
localparam REG_STATUS = 16'h0014;
localparam REG_IRQ_RAW = 16'h0020;
localparam REG_IRQ_ENABLE = 16'h0024;
localparam REG_IRQ_STATUS = 16'h0028;
localparam REG_GRP_INDEX = 16'h0030;
localparam REG_GRP_CTRL = 16'h0034;
localparam REG_GRP_DATA0 = 16'h0040;
localparam REG_PORT_EN0 = 16'h0080;
localparam REG_PORT_EN_ACTIVE0 = 16'h0090;
localparam REG_FLUSH_DONE0 = 16'h00A0;
localparam REG_WEIGHT0 = 16'h00C0;
localparam REG_THRESH0 = 16'h00E0;
localparam REG_ECC_CORR_LOG = 16'h0100;
localparam REG_ECC_UNCORR_LOG = 16'h0104;
localparam REG_DROP_LOG = 16'h0108;
localparam REG_STATS_BASE = 16'h1000;
localparam REG_STATS_STRIDE = 16'h0040;

// Block code "XB", release 1.0
localparam [15:0] ID_CODE = 16'h5842;
localparam [7:0] ID_MAJOR = 8'd1;
localparam [7:0] ID_MINOR = 8'd0;
localparam [31:0] ID_VALUE = {ID_CODE, ID_MAJOR, ID_MINOR};

// CTRL and STATUS bits
localparam CTRL_APPLY_BIT = 0;
localparam STATUS_APPLY_PENDING_BIT = 0;
localparam STATUS_GRP_BUSY_BIT = 1;
localparam GRP_CTRL_WRITE_BIT = 0;
localparam GRP_CTRL_READ_BIT = 1;
localparam GRP_CTRL_BUSY_BIT = 31;

// Interrupt bits, shared by IRQ_RAW, IRQ_ENABLE and IRQ_STATUS
localparam IRQ_ECC_CORR = 0;
localparam IRQ_ECC_UNCORR = 1;
localparam IRQ_REINIT = 2;
localparam IRQ_DROP = 3;
localparam IRQ_FLUSH_DONE = 4;
localparam IRQ_EGR_ERR = 5;
localparam IRQ_W = 6;

// Per-port statistics counters, word index within a port's block
localparam STAT_RX_PKTS = 0;
localparam STAT_TX_PKTS = 1;
localparam STAT_DROP_RUNT = 2;
localparam STAT_DROP_GIANT = 3;
localparam STAT_DROP_KEEP = 4;
localparam STAT_DROP_DEST = 5;
localparam STAT_DROP_CLASS = 6;
localparam STAT_DROP_THRESH = 7;
localparam STAT_DROP_NOBUF = 8;
localparam STAT_DROP_DISABLED = 9;
localparam STAT_FLUSH_CELLS = 10;
localparam STAT_EGR_ERR_DROP = 11;
localparam STAT_ECC_CORR = 12;
localparam STAT_ECC_UNCORR = 13;
localparam STAT_MC_RETIRED = 14;
localparam STAT_EGR_DISCARD = 15;
localparam STAT_NUM = 16;

// Log register fields
localparam LOG_VALID_BIT = 31;
localparam LOG_MEM_LSB = 24;
localparam LOG_PORT_LSB = 16;
localparam LOG_ADDR_LSB = 0;
localparam LOG_REASON_LSB = 0;
