// Derived sizes, included inside every module that carries the top parameters

localparam PORT_W = $clog2(RADIX);
localparam PORT_CNT_W = $clog2(RADIX + 1);
localparam BEAT_BYTES = DATA_W / 8;
localparam WORD_W = 2 * DATA_W;
localparam CELL_WORDS = CELL_BEATS / 2;
localparam WORD_IDX_W = $clog2(CELL_WORDS);
localparam BEAT_IDX_W = $clog2(CELL_BEATS);
localparam PHASE_W = $clog2(CELL_BEATS);
localparam CELL_BYTES = CELL_BEATS * BEAT_BYTES;
localparam MAX_PKT_CELLS = (MAX_PKT_BYTES + CELL_BYTES - 1) / CELL_BYTES;
localparam PKT_BYTES_W = $clog2(MAX_PKT_BYTES + 1);
localparam ING_CELL_W = $clog2(ING_CELLS);
localparam ING_CNT_W = $clog2(ING_CELLS + 1);
localparam EGR_CELL_W = $clog2(EGR_CELLS);
localparam CRED_W = $clog2(EGR_CELLS + 1);

// Scheduling round: grant step of iteration k in phase 2k-2, accept in 2k-1
localparam SNAP_PHASE = 2 * ITERATIONS - 1;

// Dequeue pipeline: beat b of a matched cell leaves sxb_voq in phase DEQ_LAT + b
// of the cell time that follows its round
localparam DEQ_LAT = 5;

// Crossbar pipeline depth, input register to output register
localparam XBAR_LAT = 3;
