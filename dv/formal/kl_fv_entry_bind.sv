// Tracker entry properties bound for simulation

// Check the entry's input rules and its retirement in every tracker. The
// limits are loose enough for the testbench's memory and core models, so
// most busy periods stay within them and are held to the bound.
bind kl_trk_entry kl_fv_entry #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES),
    .FORMAL    (0),
    .LIM_GRANT (64),
    .LIM_MEM   (256),
    .LIM_CORE  (128),
    .LIM_PIPE  (64),
    .LIM_DATA  (64),
    .LIM_WAKE  (1024),
    .LIM_RETRY (4)
) u_fv_entry (.*);
