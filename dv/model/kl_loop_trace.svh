// Nested-loop trace generator

class kl_loop_trace;
  // Recipe
  int            num_sets;
  int            num_ways;
  int            epoch_log2;
  real           footprint;
  int            outer_loops;
  bit            near_revisit;
  int            near_distance;
  bit            hot_region;
  int            hot_lines;
  int            hot_period;
  longint        far_base;
  longint        hot_base;
  longint        seed;
  int            prior_loops;
  longint        prior_base;
  longint        stream_lines;
  longint        stream_base;

  // Expanded trace. The passes of pass_start are those of the measured
  // loop, which begins at loop_start after any prior loop and stream.
  longint        lines         [$];
  int            pass_start    [$];
  int            prelude_start [$];
  string         prelude_name  [$];
  int            loop_start;
  longint        far_lines;

  bit     [63:0] rng_state;

  function new();
    num_sets = 256;
    num_ways = 16;
    epoch_log2 = KL_EPOCH_LOG2_RESET;
    footprint = 1.5;
    outer_loops = 12;
    near_revisit = 1;
    near_distance = 384;
    hot_region = 1;
    hot_lines = 64;
    hot_period = 16;
    far_base = 'h100000;
    hot_base = 'h800000;
    seed = 'h5eed_1234;
    prior_loops = 0;
    prior_base = 'h200000;
    stream_lines = 0;
    stream_base = 'h100000;
  endfunction

  // Parse an on or off switch
  function bit parse_switch(string name, string value, ref bit flag);
    if (value == "on") flag = 1;
    else if (value == "off") flag = 0;
    else begin
      $display("[TRACE] recipe key %s takes on or off, not %s", name, value);
      return 0;
    end
    return 1;
  endfunction

  // Read "name value" pairs, ignoring blank lines and lines starting with #
  function bit load(string path);
    bit ok;
    int fd;
    string text;
    string name;
    string value;

    ok = 1;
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
        "near_revisit": ok &= parse_switch(name, value, near_revisit);
        "near_distance": near_distance = value.atoi();
        "hot_region": ok &= parse_switch(name, value, hot_region);
        "hot_lines": hot_lines = value.atoi();
        "hot_period": hot_period = value.atoi();
        "far_base": void'($sscanf(value, "%h", far_base));
        "hot_base": void'($sscanf(value, "%h", hot_base));
        "seed": void'($sscanf(value, "%h", seed));
        "prior_loops": prior_loops = value.atoi();
        "prior_base": void'($sscanf(value, "%h", prior_base));
        "stream_lines": stream_lines = value.atoi();
        "stream_base": void'($sscanf(value, "%h", stream_base));
        default: $display("[TRACE] unknown recipe key %s", name);
      endcase
    end
    $fclose(fd);
    return ok;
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
    longint pass_length;
    lines.delete();
    pass_start.delete();
    prelude_start.delete();
    prelude_name.delete();
    rng_state   = (seed == 0) ? 64'h1 : 64'(seed);
    far_lines   = longint'(footprint * num_sets * num_ways);
    pass_length = near_revisit ? far_lines + near_distance : far_lines;

    // Read a prior loop of the far set's size, plain and in line order
    for (int loop_index = 0; loop_index < prior_loops; loop_index++) begin
      prelude_start.push_back(lines.size());
      prelude_name.push_back($sformatf("prior loop pass %0d", loop_index));
      for (longint j = 0; j < far_lines; j++) lines.push_back(prior_base + j);
    end

    // Stream lines that are never read again
    if (stream_lines > 0) begin
      prelude_start.push_back(lines.size());
      prelude_name.push_back("stream");
      for (longint j = 0; j < stream_lines; j++) lines.push_back(stream_base + j);
    end
    loop_start = lines.size();

    for (int loop_index = 0; loop_index < outer_loops; loop_index++) begin
      pass_start.push_back(lines.size());
      for (longint j = 0; j < pass_length; j++) begin
        // Stream the far set once per pass
        if (j < far_lines) lines.push_back(far_base + j);

        // Revisit a recent far line once, shortly after its first touch
        if (near_revisit && j >= near_distance) lines.push_back(far_base + j - near_distance);

        // Touch the hot region now and then
        if (hot_region && j % hot_period == 0) begin
          hot_pick = next_random();
          lines.push_back(hot_base + longint'(hot_pick % hot_lines));
        end
      end
    end
  endfunction

  function void describe();
    $display("[TRACE] %0d sets x %0d ways, epoch of 2^%0d fills", num_sets, num_ways, epoch_log2);
    if (prior_loops > 0)
      $display("[TRACE] first %0d passes of a prior loop over %0d lines", prior_loops, far_lines);
    if (stream_lines > 0) $display("[TRACE] then a stream of %0d lines", stream_lines);
    $display("[TRACE] far set %0d lines (%.2f x capacity), %0d passes", far_lines, footprint,
             outer_loops);
    if (near_revisit) $display("[TRACE] near reuse after %0d lines", near_distance);
    else $display("[TRACE] no near reuse");
    if (hot_region)
      $display("[TRACE] %0d hot lines touched every %0d lines", hot_lines, hot_period);
    else $display("[TRACE] no hot region");
    $display("[TRACE] %0d accesses in total", lines.size());
  endfunction
endclass
