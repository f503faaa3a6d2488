// Error and event types logged per slice

localparam ERR_TYPE_W = 4;
localparam [ERR_TYPE_W-1:0] ERR_NONE = 4'd0;
localparam [ERR_TYPE_W-1:0] ERR_TAG_CE = 4'd1;
localparam [ERR_TYPE_W-1:0] ERR_TAG_UE = 4'd2;
localparam [ERR_TYPE_W-1:0] ERR_TAG_HARD = 4'd3;
localparam [ERR_TYPE_W-1:0] ERR_DATA_CE = 4'd4;
localparam [ERR_TYPE_W-1:0] ERR_DATA_UE = 4'd5;
localparam [ERR_TYPE_W-1:0] ERR_MEM_RD = 4'd6;
localparam [ERR_TYPE_W-1:0] ERR_MEM_WR = 4'd7;
localparam [ERR_TYPE_W-1:0] ERR_PROTOCOL = 4'd8;
localparam [ERR_TYPE_W-1:0] ERR_REPL_PARITY = 4'd9;
localparam ERR_SYN_W = 8;
