// Table formats and internal requests of the parser and lookup
package tg_lookup_pkg;

  import tg_pkg::*;

  // Keys
  localparam int unsigned UC_KEY_W = VID_W + MAC_W;
  localparam int unsigned MC_HASH_KEY_W = VID_W + MC_GROUP_HASH_W;
  localparam int unsigned MC_UPPER_W = IP_W - MC_GROUP_HASH_W;

  // Hashing
  localparam int unsigned HASH_W = 16;
  localparam logic [HASH_W-1:0] HASH_POLY_WAY0 = 16'h1021;
  localparam logic [HASH_W-1:0] HASH_POLY_WAY1 = 16'h8BB7;
  localparam logic [HASH_W-1:0] HASH_SEED_WAY0 = 16'hFFFF;
  localparam logic [HASH_W-1:0] HASH_SEED_WAY1 = 16'h0000;

  // Candidates of one multicast lookup: both bucket rows, then the stash
  localparam int unsigned CAND_N = WAYS * BUCKET_ENTRIES + STASH_ENTRIES;
  localparam int unsigned SLOT_W = $clog2(BUCKET_ENTRIES);
  localparam int unsigned STASH_W = $clog2(STASH_ENTRIES);

  // Update engine limits
  localparam int unsigned MAX_MOVES = 8;
  localparam int unsigned WALK_TRIES = 4;
  localparam int unsigned SA_WAIT_MAX = 4;
  // Row writes a copy can hold before it applies them
  localparam int unsigned COPY_WRITE_DEPTH = 4;

  // Entry index space seen by software
  localparam int unsigned UC_WAY_ENTRIES = UC_BUCKETS * BUCKET_ENTRIES;
  localparam int unsigned MC_WAY_ENTRIES = MC_BUCKETS * BUCKET_ENTRIES;
  localparam int unsigned UC_STASH_BASE = WAYS * UC_WAY_ENTRIES;
  localparam int unsigned MC_STASH_BASE = WAYS * MC_WAY_ENTRIES;

  // Aging visits every unicast row, then every stash entry
  localparam int unsigned AGE_SLOT_W = 12;
  localparam int unsigned AGE_ROWS = WAYS * UC_BUCKETS;
  localparam int unsigned AGE_SLOTS = AGE_ROWS + STASH_ENTRIES;
  localparam int unsigned AGE_PRESCALE_W = 4;

  // Row address, a bucket of either table or a VID
  localparam int unsigned TBL_ADDR_W = VID_W;

  typedef struct packed {
    logic valid;
    logic is_static;
    logic hit;
    logic [PORT_W-1:0] port;
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] mac;
  } tg_uc_entry_t;

  typedef struct packed {
    logic valid;
    logic [NUM_XPORTS-1:0] map;
    logic [VID_W-1:0] vid;
    logic [IP_W-1:0] group;
  } tg_mc_entry_t;

  typedef struct packed {
    logic [NUM_XPORTS-1:0] untag_map;
    logic [NUM_XPORTS-1:0] member_map;
  } tg_vlan_entry_t;

  typedef tg_uc_entry_t [BUCKET_ENTRIES-1:0] tg_uc_row_t;
  typedef tg_mc_entry_t [BUCKET_ENTRIES-1:0] tg_mc_row_t;

  localparam int unsigned UC_ENTRY_W = $bits(tg_uc_entry_t);
  localparam int unsigned MC_ENTRY_W = $bits(tg_mc_entry_t);
  localparam int unsigned UC_ROW_W = $bits(tg_uc_row_t);
  localparam int unsigned MC_ROW_W = $bits(tg_mc_row_t);
  localparam int unsigned VLAN_ENTRY_W = $bits(tg_vlan_entry_t);
  localparam int unsigned ROW_W = (UC_ROW_W > MC_ROW_W) ? UC_ROW_W : MC_ROW_W;

  // Table-neutral view of an entry inside the update engine. The key holds
  // the MAC or, in its low bits, the IPv4 group
  typedef struct packed {
    logic valid;
    logic is_static;
    logic hit;
    logic [PORT_W-1:0] port;
    logic [NUM_XPORTS-1:0] map;
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] key;
  } tg_gen_entry_t;

  // Row write broadcast from the update engine to every copy
  typedef struct packed {
    tg_tbl_sel_e table_sel;
    logic stash;
    logic way;
    logic [TBL_ADDR_W-1:0] addr;
    logic [ROW_W-1:0] data;
  } tg_tbl_write_t;

  // Key under work in the update engine
  typedef struct packed {
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] key;
  } tg_engine_key_t;

  // Master copy reads of one engine step
  typedef struct packed {
    logic [WAYS-1:0] read;
    logic mc;
    logic [WAYS-1:0][UC_BUCKET_W-1:0] bucket;
    logic vlan_read;
    logic [VID_W-1:0] vlan_addr;
  } tg_master_read_t;

  // Row write handed to the broadcast
  typedef struct packed {
    logic valid;
    tg_tbl_write_t write;
  } tg_row_write_req_t;

  // Key search over the rows just read and the stash
  typedef struct packed {
    logic found;
    logic found_stash;
    logic found_way;
    logic [SLOT_W-1:0] found_slot;
    logic [STASH_W-1:0] found_stash_slot;
    tg_gen_entry_t found_entry;
  } tg_engine_match_t;

  typedef struct packed {
    logic [WAYS-1:0] row_has_free;
    logic [WAYS-1:0][SLOT_W-1:0] row_free_slot;
    logic stash_has_free;
    logic [STASH_W-1:0] stash_free_slot;
  } tg_engine_free_t;

  // End of a cuckoo walk
  typedef struct packed {
    logic done;
    logic full;
    logic [TBL_INDEX_W-1:0] index;
  } tg_walk_result_t;

  // Lookup request from a port to its copy
  typedef struct packed {
    logic valid;
    logic mc;
    logic tag;
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] mac;
    logic [UC_BUCKET_W-1:0] bucket0;
    logic [UC_BUCKET_W-1:0] bucket1;
  } tg_lkp_req_t;

  // DA lookup result, raw enough for both the early and the final decision
  typedef struct packed {
    logic valid;
    logic uc_hit;
    logic [PORT_W-1:0] uc_port;
    logic [CAND_N-1:0] cand_match;
    logic [CAND_N-1:0][MC_UPPER_W-1:0] cand_upper;
    logic [CAND_N-1:0][NUM_XPORTS-1:0] cand_map;
    tg_vlan_entry_t vlan;
  } tg_da_result_t;

  typedef struct packed {
    logic valid;
    logic tag;
    logic found;
    tg_uc_entry_t entry;
  } tg_sa_result_t;

  // Learn, move or refresh request of one good frame
  typedef struct packed {
    logic valid;
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] mac;
    logic [PORT_W-1:0] port;
  } tg_learn_req_t;

  // Entry conversions
  function automatic tg_gen_entry_t uc_to_gen(tg_uc_entry_t entry);
    tg_gen_entry_t gen;
    gen = '0;
    gen.valid = entry.valid;
    gen.is_static = entry.is_static;
    gen.hit = entry.hit;
    gen.port = entry.port;
    gen.vid = entry.vid;
    gen.key = entry.mac;
    return gen;
  endfunction

  function automatic tg_gen_entry_t mc_to_gen(tg_mc_entry_t entry);
    tg_gen_entry_t gen;
    gen = '0;
    gen.valid = entry.valid;
    gen.is_static = 1'b1;
    gen.map = entry.map;
    gen.vid = entry.vid;
    gen.key = {{(MAC_W - IP_W) {1'b0}}, entry.group};
    return gen;
  endfunction

  // A neutral entry carries the fields of both tables, and each conversion
  // keeps its own
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tg_uc_entry_t gen_to_uc(tg_gen_entry_t gen);
    tg_uc_entry_t entry;
    entry.valid = gen.valid;
    entry.is_static = gen.is_static;
    entry.hit = gen.hit;
    entry.port = gen.port;
    entry.vid = gen.vid;
    entry.mac = gen.key;
    return entry;
  endfunction

  function automatic tg_mc_entry_t gen_to_mc(tg_gen_entry_t gen);
    tg_mc_entry_t entry;
    entry.valid = gen.valid;
    entry.map   = gen.map;
    entry.vid   = gen.vid;
    entry.group = gen.key[IP_W-1:0];
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot of a raw row as a neutral entry
  function automatic tg_gen_entry_t row_entry(logic mc, logic [ROW_W-1:0] row,
                                              logic [SLOT_W-1:0] slot);
    tg_uc_row_t uc_row;
    tg_mc_row_t mc_row;
    uc_row = tg_uc_row_t'(row[UC_ROW_W-1:0]);
    mc_row = tg_mc_row_t'(row[MC_ROW_W-1:0]);
    return mc ? mc_to_gen(mc_row[slot]) : uc_to_gen(uc_row[slot]);
  endfunction

  // Raw row with one slot replaced
  function automatic logic [ROW_W-1:0] row_replace(logic mc, logic [ROW_W-1:0] row,
                                                   logic [SLOT_W-1:0] slot, tg_gen_entry_t gen);
    tg_uc_row_t uc_row;
    tg_mc_row_t mc_row;
    uc_row = tg_uc_row_t'(row[UC_ROW_W-1:0]);
    mc_row = tg_mc_row_t'(row[MC_ROW_W-1:0]);
    uc_row[slot] = gen_to_uc(gen);
    mc_row[slot] = gen_to_mc(gen);
    return mc ? ROW_W'(mc_row) : ROW_W'(uc_row);
  endfunction

  // Neutral entry as raw write data for a stash slot
  function automatic logic [ROW_W-1:0] stash_data(logic mc, tg_gen_entry_t gen);
    return mc ? ROW_W'(gen_to_mc(gen)) : ROW_W'(gen_to_uc(gen));
  endfunction

  // Software index of a bucket slot or stash slot
  function automatic logic [TBL_INDEX_W-1:0] slot_index(
      logic mc, logic way, logic [UC_BUCKET_W-1:0] bucket, logic [SLOT_W-1:0] slot);
    logic [TBL_INDEX_W-1:0] base;
    base = way ? (mc ? TBL_INDEX_W'(MC_WAY_ENTRIES) : TBL_INDEX_W'(UC_WAY_ENTRIES)) : '0;
    return base + TBL_INDEX_W'({bucket, slot});
  endfunction

  function automatic logic [TBL_INDEX_W-1:0] stash_index(logic mc, logic [STASH_W-1:0] slot);
    return (mc ? TBL_INDEX_W'(MC_STASH_BASE) : TBL_INDEX_W'(UC_STASH_BASE)) + TBL_INDEX_W'(slot);
  endfunction

  // Row write of one entry to a bucket slot or the stash
  function automatic tg_tbl_write_t slot_write(logic mc, logic way, logic [UC_BUCKET_W-1:0] bucket,
                                               logic [ROW_W-1:0] row, logic [SLOT_W-1:0] slot,
                                               tg_gen_entry_t entry);
    tg_tbl_write_t write;
    write.table_sel = mc ? TBL_MC : TBL_UC;
    write.stash = 1'b0;
    write.way = way;
    write.addr = TBL_ADDR_W'(bucket);
    write.data = row_replace(mc, row, slot, entry);
    return write;
  endfunction

  function automatic tg_tbl_write_t stash_write(logic mc, logic [STASH_W-1:0] slot,
                                                tg_gen_entry_t entry);
    tg_tbl_write_t write;
    write.table_sel = mc ? TBL_MC : TBL_UC;
    write.stash = 1'b1;
    write.way = 1'b0;
    write.addr = TBL_ADDR_W'(slot);
    write.data = stash_data(mc, entry);
    return write;
  endfunction

endpackage
