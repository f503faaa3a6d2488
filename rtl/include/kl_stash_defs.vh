// Stash unit sizes and AXI encodings

// Write bursts held until their B response, and write line slots
localparam STW_BURST_NUM = 16;
localparam STW_BURST_W = 4;
localparam STW_SLOT_NUM = 32;
localparam STW_SLOT_W = 5;

// Read bursts waiting to be split, and read line slots
localparam STR_BURST_NUM = 4;
localparam STR_SLOT_NUM = 32;
localparam STR_SLOT_W = 5;

// Beat credits the unit grants the data-out switch after reset
localparam STASH_CREDITS = 8;

// Line operations each slice queue holds, one credit each
localparam STQ_DEPTH = 4;

// AXI fields
localparam AXI_ID_W = 8;
localparam AXI_LEN_W = 8;
localparam BEAT_ADDR_W = 39;
localparam BEAT_STRB_W = 32;
localparam LINE_STRB_W = 64;
localparam STASH_WORD_W = 512 + LINE_STRB_W;

localparam [1:0] AXI_BURST_FIXED = 2'd0;
localparam [1:0] AXI_BURST_INCR = 2'd1;
localparam [1:0] AXI_BURST_WRAP = 2'd2;
localparam [2:0] AXI_SIZE_BEAT = 3'd5;
localparam [1:0] AXI_RESP_OKAY = 2'b00;
localparam [1:0] AXI_RESP_SLVERR = 2'b10;
