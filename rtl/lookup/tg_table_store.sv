// Table RAMs and stashes of one copy, the master or a lookup copy. Each cycle
// the RAMs take one access, in priority order: the init clear, a row write,
// then the reads asked for. Row and stash writes land at the same clock edge,
// so a row read and the stash seen with its data belong to one table state.
module tg_table_store
  import tg_pkg::*;
  import tg_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic store_init,
    input logic [TBL_ADDR_W-1:0] store_init_addr,
    input logic store_write,
    input tg_tbl_write_t store_write_data,
    input logic [WAYS-1:0] store_read,
    input logic store_mc,
    input logic [WAYS-1:0][UC_BUCKET_W-1:0] store_bucket,
    input logic store_vlan_read,
    input logic [VID_W-1:0] store_vlan_addr,

    output logic [WAYS-1:0][UC_ROW_W-1:0] store_uc_rdata,
    output logic [WAYS-1:0][MC_ROW_W-1:0] store_mc_rdata,
    output tg_vlan_entry_t store_vlan_rdata,
    output tg_uc_entry_t store_uc_stash[STASH_ENTRIES],
    output tg_mc_entry_t store_mc_stash[STASH_ENTRIES]
);

  localparam logic [VLAN_ENTRY_W-1:0] VLAN_DEFAULT = '1;

  logic row_write;
  logic [WAYS-1:0] uc_en;
  logic [WAYS-1:0] mc_en;
  logic vlan_en;
  logic ram_write;
  logic [WAYS-1:0][UC_BUCKET_W-1:0] ram_bucket;
  logic [VID_W-1:0] vlan_addr;
  logic [UC_ROW_W-1:0] uc_wdata;
  logic [MC_ROW_W-1:0] mc_wdata;
  logic [VLAN_ENTRY_W-1:0] vlan_wdata;
  logic [VLAN_ENTRY_W-1:0] vlan_rdata;

  assign row_write = store_write && !store_write_data.stash;
  assign ram_write = store_init || row_write;

  // One access per RAM and cycle: init, a row write or the reads asked for
  always_comb begin
    ram_bucket = store_bucket;
    vlan_addr = store_vlan_addr;
    uc_wdata = store_write_data.data[UC_ROW_W-1:0];
    mc_wdata = store_write_data.data[MC_ROW_W-1:0];
    vlan_wdata = store_write_data.data[VLAN_ENTRY_W-1:0];
    uc_en = store_read & {WAYS{!store_mc}};
    mc_en = store_read & {WAYS{store_mc}};
    vlan_en = store_vlan_read;
    if (store_init) begin
      for (int way = 0; way < WAYS; way++) begin
        ram_bucket[way] = store_init_addr[UC_BUCKET_W-1:0];
      end
      uc_en = {WAYS{store_init_addr < TBL_ADDR_W'(UC_BUCKETS)}};
      mc_en = {WAYS{store_init_addr < TBL_ADDR_W'(MC_BUCKETS)}};
      vlan_en = 1'b1;
      vlan_addr = store_init_addr;
      uc_wdata = '0;
      mc_wdata = '0;
      vlan_wdata = (store_init_addr == TBL_ADDR_W'(1)) ? VLAN_DEFAULT : '0;
    end else if (row_write) begin
      uc_en = '0;
      mc_en = '0;
      ram_bucket[store_write_data.way] = store_write_data.addr[UC_BUCKET_W-1:0];
      uc_en[store_write_data.way] = (store_write_data.table_sel == TBL_UC);
      mc_en[store_write_data.way] = (store_write_data.table_sel == TBL_MC);
      vlan_en = (store_write_data.table_sel == TBL_VLAN);
      vlan_addr = store_write_data.addr;
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    tg_ram_1p #(
        .WIDTH(UC_ROW_W),
        .DEPTH(UC_BUCKETS)
    ) u_uc_ram (
        .clk(clk),
        .ram_en(uc_en[way]),
        .ram_write(ram_write),
        .ram_addr(ram_bucket[way]),
        .ram_wdata(uc_wdata),
        .ram_rdata(store_uc_rdata[way])
    );

    tg_ram_1p #(
        .WIDTH(MC_ROW_W),
        .DEPTH(MC_BUCKETS)
    ) u_mc_ram (
        .clk(clk),
        .ram_en(mc_en[way]),
        .ram_write(ram_write),
        .ram_addr(ram_bucket[way][MC_BUCKET_W-1:0]),
        .ram_wdata(mc_wdata),
        .ram_rdata(store_mc_rdata[way])
    );
  end

  tg_ram_1p #(
      .WIDTH(VLAN_ENTRY_W),
      .DEPTH(VLANS)
  ) u_vlan_ram (
      .clk(clk),
      .ram_en(vlan_en),
      .ram_write(ram_write),
      .ram_addr(vlan_addr),
      .ram_wdata(vlan_wdata),
      .ram_rdata(vlan_rdata)
  );

  assign store_vlan_rdata = tg_vlan_entry_t'(vlan_rdata);

  // Stashes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < STASH_ENTRIES; slot++) begin
        store_uc_stash[slot] <= '0;
        store_mc_stash[slot] <= '0;
      end
    end else if (store_write && store_write_data.stash) begin
      for (int slot = 0; slot < STASH_ENTRIES; slot++) begin
        if (store_write_data.addr[STASH_W-1:0] == STASH_W'(slot)) begin
          if (store_write_data.table_sel == TBL_UC) begin
            store_uc_stash[slot] <= tg_uc_entry_t'(store_write_data.data[UC_ENTRY_W-1:0]);
          end
          if (store_write_data.table_sel == TBL_MC) begin
            store_mc_stash[slot] <= tg_mc_entry_t'(store_write_data.data[MC_ENTRY_W-1:0]);
          end
        end
      end
    end
  end

endmodule
