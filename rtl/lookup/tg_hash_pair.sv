// Bucket indices of one key in both ways of a table
module tg_hash_pair
  import tg_pkg::*;
  import tg_lookup_pkg::*;
#(
    parameter int unsigned KEY_W   = UC_KEY_W,
    parameter int unsigned BUCKETS = UC_BUCKETS,
    parameter int unsigned INDEX_W = UC_BUCKET_W
) (
    input  logic [KEY_W-1:0]              hash_key,
    output logic [ WAYS-1:0][INDEX_W-1:0] hash_bucket
);

  tg_hash #(
      .KEY_W(KEY_W),
      .POLY(HASH_POLY_WAY0),
      .SEED(HASH_SEED_WAY0),
      .BUCKETS(BUCKETS),
      .INDEX_W(INDEX_W)
  ) u_hash0 (
      .hash_key  (hash_key),
      .hash_index(hash_bucket[0])
  );

  tg_hash #(
      .KEY_W(KEY_W),
      .POLY(HASH_POLY_WAY1),
      .SEED(HASH_SEED_WAY1),
      .BUCKETS(BUCKETS),
      .INDEX_W(INDEX_W)
  ) u_hash1 (
      .hash_key  (hash_key),
      .hash_index(hash_bucket[1])
  );

endmodule
