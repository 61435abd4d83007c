// Testbench package: shared run state, helpers and the bus-functional models
package tg_tb_pkg;
  import tg_pkg::*;

  localparam int unsigned PATTERN_PERIOD = 33;
  localparam int unsigned PATTERN_VALID_10G = 8;
  localparam int unsigned PATTERN_VALID_25G = 20;
  localparam int unsigned MAX_EPOCHS = 64;
  localparam longint unsigned UNSET = 64'hFFFF_FFFF_FFFF_FFFF;

  // Run state
  longint unsigned epoch_base[MAX_EPOCHS];
  int log_fd;
  longint unsigned last_activity;
  bit in_reset;

  // Valid and strobe pattern: count of every 33 cycles, spread evenly
  function automatic bit pattern_valid(longint unsigned cycle, int speed, int phase);
    longint unsigned count;
    count = speed != 0 ? PATTERN_VALID_25G : PATTERN_VALID_10G;
    return ((cycle + longint'(phase)) * count) % PATTERN_PERIOD < count;
  endfunction

  function automatic bit epoch_due(int epoch, longint unsigned cycle, longint unsigned offset);
    if (epoch_base[epoch] == UNSET) return 1'b0;
    return cycle >= epoch_base[epoch] + offset;
  endfunction

  function automatic int nibble(byte character);
    if (character >= "0" && character <= "9") return character - "0";
    if (character >= "a" && character <= "f") return character - "a" + 10;
    if (character >= "A" && character <= "F") return character - "A" + 10;
    return 0;
  endfunction

  function automatic void hex_to_bytes(input string text, ref byte unsigned data[]);
    int length;
    length = text.len() / 2;
    data   = new[length];
    for (int i = 0; i < length; i++) begin
      data[i] = byte'(nibble(text[2*i]) * 16 + nibble(text[2*i+1]));
    end
  endfunction

  // Xorshift, so every simulator draws the same sequence
  class tg_tb_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'd1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return int'(state[31:0]);
    endfunction

    function bit percent(int value);
      return (next() % 100) < value;
    endfunction
  endclass

  `include "tg_tb_frame.svh"
  `include "tg_pcs_rx_model.svh"
  `include "tg_pcs_tx_model.svh"
  `include "tg_axis_source.svh"
  `include "tg_axis_sink.svh"
  `include "tg_axil_master.svh"

endpackage
