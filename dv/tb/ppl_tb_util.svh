class ppl_tb_log;
  static int unsigned errors = 0;
  static string first = "";
  static bit mismatch_printed = 0;
  static int unsigned print_limit = 20;

  static function void error(string message);
    if (errors == 0) first = message;
    errors++;
    if (errors <= print_limit) $display("[%0t] error: %s", $time, message);
  endfunction

  static function void clear();
    errors = 0;
    first = "";
    mismatch_printed = 0;
  endfunction
endclass

// splitmix64, for the register driver and the tests' own choices
class ppl_tb_rand;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h5DEE_CE66_D1CE_4E5B;
  endfunction

  function longint unsigned next();
    longint unsigned z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function ppl_tb_rand spawn();
    ppl_tb_rand child = new(next());
    return child;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + int'(next() % longint'(high - low + 1));
  endfunction

  function bit chance(int unsigned percent);
    return (next() % 100) < percent;
  endfunction
endclass

// Irwin-Hall sum of twelve uniforms, clipped to 16 bits
function automatic int ppl_tb_gauss(real sigma);
  real sum = -6.0;
  int  value;
  for (int k = 0; k < 12; k++) sum += real'($urandom) / 4294967296.0;
  value = $rtoi(sum * sigma + ((sum >= 0.0) ? 0.5 : -0.5));
  if (value > 32767) value = 32767;
  if (value < -32768) value = -32768;
  return value;
endfunction

function automatic bit ppl_tb_chance(int unsigned percent);
  return $urandom_range(99) < percent;
endfunction

class ppl_tb_alloc;
  longint unsigned next;
  longint unsigned limit;

  function new(longint unsigned base, longint unsigned limit);
    this.next  = base;
    this.limit = limit;
  endfunction

  // every block starts in a fresh 4 KB page, at the given byte offset
  function longint unsigned take(longint unsigned bytes, longint unsigned offset);
    longint unsigned addr = next + offset;
    next = ((addr + bytes + 64 + 4095) >> 12) << 12;
    if (next > limit) $fatal(1, "job buffers run past 0x%010h", limit);
    return addr;
  endfunction
endclass
