// Key search over two bucket rows and the stash for the update engine
module tg_engine_search
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic search_mc,
    input logic [WAYS-1:0][ROW_W-1:0] search_rows,
    input tg_gen_entry_t search_stash[STASH_ENTRIES],
    input logic [VID_W-1:0] search_vid,
    input logic [MAC_W-1:0] search_key,

    output tg_gen_entry_t search_view[WAYS][BUCKET_ENTRIES],
    output tg_engine_match_t search_match,
    output tg_engine_free_t search_free
);

  logic [WAYS-1:0][BUCKET_ENTRIES-1:0] row_match;
  logic [WAYS-1:0][BUCKET_ENTRIES-1:0] row_free;
  logic [STASH_ENTRIES-1:0] stash_match;
  logic [STASH_ENTRIES-1:0] stash_free;

  // Slot views and matches
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      for (int slot = 0; slot < BUCKET_ENTRIES; slot++) begin
        search_view[way][slot] = row_entry(search_mc, search_rows[way], SLOT_W'(slot));
        row_match[way][slot] = search_view[way][slot].valid &&
            (search_view[way][slot].vid == search_vid) &&
            (search_view[way][slot].key == search_key);
        row_free[way][slot] = !search_view[way][slot].valid;
      end
    end
    for (int slot = 0; slot < STASH_ENTRIES; slot++) begin
      stash_match[slot] = search_stash[slot].valid && (search_stash[slot].vid == search_vid) &&
          (search_stash[slot].key == search_key);
      stash_free[slot] = !search_stash[slot].valid;
    end
  end

  // First match: way 0, way 1, then the stash
  logic found_stash;
  logic found_way;
  logic [SLOT_W-1:0] found_slot;
  logic [STASH_W-1:0] found_stash_slot;

  always_comb begin
    found_stash = !(|row_match);
    found_way = !(|row_match[0]);
    found_slot = '0;
    found_stash_slot = '0;
    for (int slot = BUCKET_ENTRIES - 1; slot >= 0; slot--) begin
      if (row_match[found_way][slot]) begin
        found_slot = SLOT_W'(slot);
      end
    end
    for (int slot = STASH_ENTRIES - 1; slot >= 0; slot--) begin
      if (stash_match[slot]) begin
        found_stash_slot = STASH_W'(slot);
      end
    end
  end

  // First free slots
  logic [WAYS-1:0][SLOT_W-1:0] row_free_slot;
  logic [STASH_W-1:0] stash_free_slot;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      row_free_slot[way] = '0;
      for (int slot = BUCKET_ENTRIES - 1; slot >= 0; slot--) begin
        if (row_free[way][slot]) begin
          row_free_slot[way] = SLOT_W'(slot);
        end
      end
    end
    stash_free_slot = '0;
    for (int slot = STASH_ENTRIES - 1; slot >= 0; slot--) begin
      if (stash_free[slot]) begin
        stash_free_slot = STASH_W'(slot);
      end
    end
  end

  always_comb begin
    search_match.found = (|row_match) || (|stash_match);
    search_match.found_stash = found_stash;
    search_match.found_way = found_way;
    search_match.found_slot = found_slot;
    search_match.found_stash_slot = found_stash_slot;
    search_match.found_entry = found_stash ? search_stash[found_stash_slot] :
        search_view[found_way][found_slot];
    for (int way = 0; way < WAYS; way++) begin
      search_free.row_has_free[way] = |row_free[way];
    end
    search_free.row_free_slot   = row_free_slot;
    search_free.stash_has_free  = |stash_free;
    search_free.stash_free_slot = stash_free_slot;
  end

endmodule
