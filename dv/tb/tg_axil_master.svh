// Register bus master: runs the command list in order, one access at a time
class tg_axil_master;
  localparam longint unsigned ACCESS_LIMIT = 2000;

  typedef enum int {
    CMD_WRITE,
    CMD_READ,
    CMD_POLL,
    CMD_GO
  } tg_cmd_kind_e;

  typedef struct {
    tg_cmd_kind_e kind;
    int epoch;
    longint unsigned cycle;
    logic [REG_ADDR_W-1:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    int limit;
  } tg_cmd_t;

  typedef enum int {
    BUS_IDLE,
    BUS_WRITE,
    BUS_WRITE_RESPONSE,
    BUS_READ,
    BUS_READ_RESPONSE
  } tg_bus_state_e;

  tg_cmd_t queue[$];
  tg_bus_state_e state;
  longint unsigned issue_cycle;
  longint unsigned access_cycle;
  int attempts;
  bit awvalid;
  bit wvalid;
  bit arvalid;
  bit bready;
  bit rready;
  logic [REG_ADDR_W-1:0] address;
  logic [31:0] wdata;
  // Write cycle of the latest COMMIT, for PCS models that change speed after it
  int commit_count;
  longint unsigned commit_cycle;

  function new();
    state   = BUS_IDLE;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;

    commit_count = 0;
    commit_cycle = 0;
  endfunction

  function bit busy();
    return state != BUS_IDLE || queue.size() != 0;
  endfunction

  function void add(tg_cmd_t command);
    queue.push_back(command);
  endfunction

  function void sample (longint unsigned cycle, logic awready, logic wready, logic bvalid,
                        logic [1:0] bresp, logic arready, logic rvalid, logic [31:0] rdata,
                        logic [1:0] rresp);
    tg_cmd_t head;
    if (state == BUS_IDLE) return;
    head = queue[0];
    if (cycle > access_cycle + ACCESS_LIMIT) begin
      $fdisplay(log_fd, "bustimeout %0d %04x", cycle, head.address);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      arvalid = 1'b0;
      bready  = 1'b0;
      rready  = 1'b0;
      void'(queue.pop_front());
      state = BUS_IDLE;
      return;
    end
    case (state)
      BUS_WRITE: begin
        if (awvalid && awready) $fdisplay(log_fd, "taken %0d %04x", cycle, head.address);
        if (awvalid && awready) awvalid = 1'b0;
        if (wvalid && wready) wvalid = 1'b0;
        if (!awvalid && !wvalid) begin
          // The later of the two handshakes fixes when a time-base write acts
          $fdisplay(log_fd, "wa %0d %04x", cycle, head.address);
          if (head.address == REG_COMMIT && head.data[0]) begin
            commit_count++;
            commit_cycle = cycle;
          end
          state = BUS_WRITE_RESPONSE;
        end
      end
      BUS_WRITE_RESPONSE: begin
        if (bvalid && bready) begin
          $fdisplay(log_fd, "wr %0d %0d %04x %08x %0d", issue_cycle, cycle, head.address,
                    head.data, bresp);
          bready = 1'b0;
          void'(queue.pop_front());
          state = BUS_IDLE;
        end
      end
      BUS_READ: begin
        if (arvalid && arready) begin
          $fdisplay(log_fd, "taken %0d %04x", cycle, head.address);
          $fdisplay(log_fd, "ra %0d %04x", cycle, head.address);
          arvalid = 1'b0;
          state   = BUS_READ_RESPONSE;
        end
      end
      BUS_READ_RESPONSE: begin
        if (rvalid && rready) begin
          rready = 1'b0;
          attempts++;
          if (head.kind == CMD_READ) begin
            $fdisplay(log_fd, "rd %0d %0d %04x %08x %0d", issue_cycle, cycle, head.address, rdata,
                      rresp);
            void'(queue.pop_front());
            state = BUS_IDLE;
          end else if ((rdata & head.mask) == head.data || attempts >= head.limit) begin
            $fdisplay(log_fd, "poll %0d %0d %04x %08x %0d %0d", issue_cycle, cycle, head.address,
                      rdata, rresp, (rdata & head.mask) == head.data);
            void'(queue.pop_front());
            state = BUS_IDLE;
          end else begin
            state = BUS_READ;
          end
        end
      end
      default: ;
    endcase
  endfunction

  function void drive(longint unsigned cycle);
    tg_cmd_t head;
    if (in_reset) begin
      if (state != BUS_IDLE) begin
        $fdisplay(log_fd, "abort %0d %04x", cycle, queue[0].address);
        void'(queue.pop_front());
      end
      state   = BUS_IDLE;
      awvalid = 1'b0;
      wvalid  = 1'b0;
      arvalid = 1'b0;
      bready  = 1'b0;
      rready  = 1'b0;
      return;
    end
    if (state == BUS_READ && !arvalid) begin
      access_cycle = cycle;
      arvalid = 1'b1;
      rready = 1'b1;
    end
    while (state == BUS_IDLE && queue.size() != 0 && queue[0].kind == CMD_GO) begin
      epoch_base[queue[0].epoch] = cycle;
      $fdisplay(log_fd, "go %0d %0d", queue[0].epoch, cycle);
      void'(queue.pop_front());
    end
    if (state != BUS_IDLE || queue.size() == 0) return;
    head = queue[0];
    if (!epoch_due(head.epoch, cycle, head.cycle)) return;
    issue_cycle = cycle;
    access_cycle = cycle;
    address = head.address;
    attempts = 0;
    if (head.kind == CMD_WRITE) begin
      wdata   = head.data;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      bready  = 1'b1;
      state   = BUS_WRITE;
    end else begin
      arvalid = 1'b1;
      rready  = 1'b1;
      state   = BUS_READ;
    end
  endfunction
endclass
