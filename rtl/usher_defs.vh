// usher-demod shared definitions: fixed widths, encodings and loop constants.
// Included inside module bodies; every value here is fixed by the specification
// (doc/specification.rst). Values that depend on a module parameter are derived
// in the module from the formulas of the specification, not here.

// Bus field widths that do not depend on parameters
localparam CHANNEL_W = 4;
localparam WORD_W = 16;
localparam SYNC_W = 32;
localparam FRAME_LEN_W = 16;
localparam LOOP_SHIFT_W = 5;

// Framing words around the N data words of a frame: sync word (2) and checksum (2)
localparam FRAME_EXTRA_WORDS = 4;

// Clock gates: the block has no scan chain, so every gate's test override is held off
localparam GATE_TEST_OFF = 1'b0;

// Pipeline: issue stage, then stages P1..P9; a sample may enter P1 only when no
// sample of its channel occupies P1..P(HAZARD_STAGES)
localparam PIPE_STAGES = 9;
localparam HAZARD_STAGES = 6;

// Carrier DCO: signed sine and cosine samples, amplitude DCO_AMPLITUDE
localparam DCO_W = 12;
localparam DCO_AMPLITUDE = 2047;

// Mixer: product of sample and DCO value, rounded by MIX_SHIFT bits
localparam MIX_SHIFT = 11;
localparam MIX_ROUND = 1024;

// Integrate and dump: ACC_W = SMP_W + ACC_GUARD_W holds 5000 full-scale products
localparam ACC_GUARD_W = 13;

// AGC: normalized half-bit sums; gain code = {shift, mantissa step}, the gain falls by one
// fine step (1.02 dB or less) per code step; level band with hysteresis and a two-gear
// average (fast while the carrier is unlocked, slow once locked)
localparam NORM_W = 12;
localparam NORM_MAX = 2047;
localparam AGC_SHIFT_W = 5;
localparam AGC_MANT_W = 3;
localparam AGC_CODE_W = AGC_SHIFT_W + AGC_MANT_W;
localparam AGC_MANT_TOP = 15;
localparam AGC_LEVEL_W = 12;
localparam AGC_AVG_FRAC = 6;
localparam AGC_AVG_W = AGC_LEVEL_W + AGC_AVG_FRAC;
localparam AGC_AVG_SHIFT_ACQ = 3;
localparam AGC_AVG_SHIFT_TRACK = 6;
localparam AGC_LOW = 800;
localparam AGC_HIGH = 1100;
localparam AGC_AVG_INIT = 940;
localparam AGC_INIT_OFFSET = 7;

// Carrier lock detector: average of |norm_i| - |norm_q| against two thresholds
localparam CL_AVG_FRAC = 4;
localparam CL_AVG_W = NORM_W + CL_AVG_FRAC;
localparam CL_AVG_SHIFT = 4;
localparam CL_ON = 384;
localparam CL_OFF = 128;

// Timing lock detector: average of bits whose two half-bit gates differ in sign; below
// TL_ON the timing locks, above TL_OFF it unlocks and the timing loop takes the wide gear,
// whose proportional shift is TL_GEAR_SHIFT less
localparam TL_AVG_W = 10;
localparam TL_FULL = (1 << TL_AVG_W) - 1;
localparam TL_AVG_SHIFT = 5;
localparam TL_ON = 128;
localparam TL_OFF = 256;
localparam TL_INIT = 512;
localparam TL_GEAR_SHIFT = 2;

// Frequency-locked-loop aid: cross-product discriminator width
localparam FLL_W = 24;

// Costas phase detector product and loop filter fractions
localparam PD_W = 23;
localparam FREQ_FRAC = 8;
localparam CARRIER_KI_OFFSET = 4;

// Early-late gate timing error and bit-rate loop fraction
localparam TED_W = 13;
localparam ABS_W = 11;
localparam RATE_FRAC = 8;

// Frame synchronizer: matched-polarity sync-word error count at a frame boundary
localparam SYNC_ERR_W = 6;

// Frame synchronizer states
localparam FS_STATE_W = 2;
localparam [FS_STATE_W-1:0] FS_SCAN = 2'd0;
localparam [FS_STATE_W-1:0] FS_CHECK = 2'd1;
localparam [FS_STATE_W-1:0] FS_VERIFY = 2'd2;
localparam [FS_STATE_W-1:0] FS_LOCK = 2'd3;
localparam MISS_W = 4;
// A LOCK on a false alignment (a sync-word copy in the payload) ends after this many
// consecutive suspect frames: checksum failed and the sync word seen off the boundary
localparam FALSE_LOCK_FRAMES = 4;
localparam SUSPECT_W = 2;

// Frame buffer: pages per channel, and the page bits of the RAM address
// {channel, page, word index}
localparam FRAME_PAGES = 2;
localparam PAGE_W = $clog2(FRAME_PAGES);

// Fletcher-32 modulus
localparam [WORD_W-1:0] FLETCHER_MOD = 16'hFFFF;

// Link status bus: record fields and the status FIFO
localparam STS_DEPTH = 4;
localparam STS_DROP_W = 8;
localparam STS_DROP_MAX = 255;
