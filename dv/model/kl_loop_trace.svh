// Nested-loop trace generator

class kl_loop_trace;
  // Recipe
  int            num_sets;
  int            num_ways;
  int            epoch_log2;
  real           footprint;
  int            outer_loops;
  int            near_distance;
  int            hot_lines;
  int            hot_period;
  longint        far_base;
  longint        hot_base;
  longint        seed;

  // Expanded trace
  longint        lines         [$];
  longint        far_lines;

  bit     [63:0] rng_state;

  function new();
    num_sets = 256;
    num_ways = 16;
    epoch_log2 = KL_EPOCH_LOG2_RESET;
    footprint = 1.5;
    outer_loops = 12;
    near_distance = 384;
    hot_lines = 64;
    hot_period = 16;
    far_base = 'h100000;
    hot_base = 'h800000;
    seed = 'h5eed_1234;
  endfunction

  // Read "name value" pairs, ignoring blank lines and lines starting with #
  function bit load(string path);
    int fd;
    string text;
    string name;
    string value;

    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while (!$feof(
        fd
    )) begin
      if ($fgets(text, fd) == 0) break;
      if (text.len() == 0 || text.getc(0) == "#" || text.getc(0) == "\n") continue;
      if ($sscanf(text, "%s %s", name, value) != 2) continue;
      case (name)
        "num_sets": num_sets = value.atoi();
        "num_ways": num_ways = value.atoi();
        "epoch_log2": epoch_log2 = value.atoi();
        "footprint": footprint = value.atoreal();
        "outer_loops": outer_loops = value.atoi();
        "near_distance": near_distance = value.atoi();
        "hot_lines": hot_lines = value.atoi();
        "hot_period": hot_period = value.atoi();
        "far_base": void'($sscanf(value, "%h", far_base));
        "hot_base": void'($sscanf(value, "%h", hot_base));
        "seed": void'($sscanf(value, "%h", seed));
        default: $display("[TRACE] unknown recipe key %s", name);
      endcase
    end
    $fclose(fd);
    return 1;
  endfunction

  // Xorshift, so every simulator expands the same trace
  function bit [63:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  // Expand the recipe into line addresses
  function void build();
    bit [63:0] hot_pick;
    lines.delete();
    rng_state = (seed == 0) ? 64'h1 : 64'(seed);
    far_lines = longint'(footprint * num_sets * num_ways);

    for (int loop_index = 0; loop_index < outer_loops; loop_index++) begin
      for (longint j = 0; j < far_lines + near_distance; j++) begin
        // Stream the far set once per pass
        if (j < far_lines) lines.push_back(far_base + j);

        // Revisit a recent far line once, shortly after its first touch
        if (j >= near_distance) lines.push_back(far_base + j - near_distance);

        // Touch the hot region now and then
        if (j % hot_period == 0) begin
          hot_pick = next_random();
          lines.push_back(hot_base + longint'(hot_pick % hot_lines));
        end
      end
    end
  endfunction

  function void describe();
    $display("[TRACE] %0d sets x %0d ways, epoch of 2^%0d fills", num_sets, num_ways, epoch_log2);
    $display("[TRACE] far set %0d lines (%.2f x capacity), %0d passes", far_lines, footprint,
             outer_loops);
    $display("[TRACE] near reuse after %0d lines, %0d hot lines touched every %0d lines",
             near_distance, hot_lines, hot_period);
    $display("[TRACE] %0d accesses in total", lines.size());
  endfunction
endclass
