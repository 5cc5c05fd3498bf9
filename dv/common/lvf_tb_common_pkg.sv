// Unit testbench common pieces

package lvf_tb_common_pkg;

  // Run seed

  // Draw it here, before any testbench process runs, so that it follows
  // from the simulator's seed alone and not from the order in which the
  // processes of a testbench draw
  int unsigned run_seed = $urandom;

  // Random source

  class tb_rng;
    longint unsigned state;

    // Each testbench passes its own offset, and its seeds give the streams
    // that offset makes.
    function new(longint unsigned seed, longint unsigned offset);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + offset;
      if (state == 0) state = 64'h1;
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return int'(next() % longint'(n));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function bit permille(int unsigned value);
      return below(1000) < value;
    endfunction

    function void shuffle(ref int unsigned values[$]);
      int unsigned other;
      int unsigned swap;
      for (int i = values.size() - 1; i > 0; i--) begin
        other = below(i + 1);
        swap = values[i];
        values[i] = values[other];
        values[other] = swap;
      end
    endfunction
  endclass

  function automatic string ptr_text(lvf_pkg::ftq_ptr_t ptr);
    return $sformatf("%0d.%0d", ptr.wrap, ptr.idx);
  endfunction

endpackage
