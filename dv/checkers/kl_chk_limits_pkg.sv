// Environment limits of the checkers

package kl_chk_limits_pkg;

  // Limits of the memory and core models in cycles, and the lowest RATE of
  // any class regulated since reset (-1 while none is). The testbench sets
  // them from the settings of its models. A unit testbench that sets nothing
  // keeps these values.
  longint mem_limit = 256;
  longint core_limit = 64;
  longint credit_limit = 16;
  int mbw_rate_low = -1;

  function automatic void set_limits(longint mem, longint core, longint credit);
    mem_limit = mem;
    core_limit = core;
    credit_limit = credit;
  endfunction

  // Record the settings of one class
  function automatic void mbw_setting(bit enable, int rate);
    if (enable && (mbw_rate_low < 0 || rate < mbw_rate_low)) mbw_rate_low = rate;
  endfunction

  function automatic void clear_mbw();
    mbw_rate_low = -1;
  endfunction

  function automatic longint most(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Grant wait of one ask of the slowest regulated class
  function automatic longint mbw_wait(int trk_num);
    if (mbw_rate_low < 0) return 0;
    return longint'(trk_num) * (2 * ((256 + mbw_rate_low) / (mbw_rate_low + 1)) + 20);
  endfunction

  // Wait of a ready re-entry when the ingress takes one at least once in
  // every take_limit cycles
  function automatic longint reentry_wait(int trk_num, longint take_limit);
    return longint'(trk_num) * take_limit + 1;
  endfunction

  // Own work of one tracker, the larger of two kinds. A partial stash write
  // may run twice with one re-entry wait between, and each run may meet a
  // failed memory read. Once atomics run, an atomic may run twice as well.
  // Each kind asks the regulator at most twice.
  function automatic longint own_work(int num_slices, int num_cores, int trk_num, int evb_num,
                                      longint take_limit, bit atomics);
    longint evb_wait;
    longint snoop_time;
    longint out_time;
    longint own;
    longint atomic;
    longint longest;
    evb_wait = mem_limit + 2 * evb_num;
    snoop_time = num_cores + core_limit;
    out_time = 2 * trk_num + 2 * num_slices + credit_limit;
    own = 6 + evb_wait + most(mem_limit, snoop_time) + out_time + core_limit;
    longest = 2 * (own + evb_wait + mem_limit) + reentry_wait(trk_num, take_limit);
    if (atomics) begin
      atomic = 6 + evb_wait + most(most(mem_limit, snoop_time), out_time + core_limit) +
          16 * trk_num + out_time;
      longest = most(longest, 2 * atomic + reentry_wait(trk_num, take_limit));
    end
    return longest + 2 * mbw_wait(trk_num);
  endfunction

  // Cycles from allocation within which every tracker retires: a chain of
  // the longest length, each step its own work and a re-entry wait, and the
  // wait for a candidate way
  function automatic longint retire_bound(int num_slices, int num_cores, int trk_num, int evb_num,
                                          longint take_limit, bit atomics);
    longint own;
    longint chain;
    own = own_work(num_slices, num_cores, trk_num, evb_num, take_limit, atomics);
    chain = (2 * num_cores + 66 < trk_num) ? 2 * num_cores + 66 : trk_num;
    return chain * (own + reentry_wait(trk_num, take_limit)) + (5 + trk_num - 1) * own;
  endfunction

endpackage
