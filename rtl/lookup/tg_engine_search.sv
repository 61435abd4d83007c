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
    output logic search_found,
    output logic search_found_stash,
    output logic search_found_way,
    output logic [SLOT_W-1:0] search_found_slot,
    output logic [STASH_W-1:0] search_found_stash_slot,
    output tg_gen_entry_t search_found_entry,
    output logic [WAYS-1:0] search_row_has_free,
    output logic [WAYS-1:0][SLOT_W-1:0] search_row_free_slot,
    output logic search_stash_has_free,
    output logic [STASH_W-1:0] search_stash_free_slot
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
  always_comb begin
    search_found = (|row_match) || (|stash_match);
    search_found_stash = !(|row_match);
    search_found_way = !(|row_match[0]);
    search_found_slot = '0;
    search_found_stash_slot = '0;
    for (int slot = BUCKET_ENTRIES - 1; slot >= 0; slot--) begin
      if (row_match[search_found_way][slot]) begin
        search_found_slot = SLOT_W'(slot);
      end
    end
    for (int slot = STASH_ENTRIES - 1; slot >= 0; slot--) begin
      if (stash_match[slot]) begin
        search_found_stash_slot = STASH_W'(slot);
      end
    end
    search_found_entry = search_found_stash ? search_stash[search_found_stash_slot] :
        search_view[search_found_way][search_found_slot];
  end

  // First free slots
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      search_row_has_free[way]  = |row_free[way];
      search_row_free_slot[way] = '0;
      for (int slot = BUCKET_ENTRIES - 1; slot >= 0; slot--) begin
        if (row_free[way][slot]) begin
          search_row_free_slot[way] = SLOT_W'(slot);
        end
      end
    end
    search_stash_has_free  = |stash_free;
    search_stash_free_slot = '0;
    for (int slot = STASH_ENTRIES - 1; slot >= 0; slot--) begin
      if (stash_free[slot]) begin
        search_stash_free_slot = STASH_W'(slot);
      end
    end
  end

endmodule
