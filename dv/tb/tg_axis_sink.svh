// CPU receive stream sink with scheduled, random tready
class tg_axis_sink;
  typedef struct {
    int epoch;
    longint unsigned cycle;
    int percent;
  } tg_ready_step_t;

  tg_ready_step_t schedule[$];
  int percent;
  bit ready;
  tg_tb_random random;

  function new(longint unsigned seed);
    random  = new(seed);
    percent = 100;
    ready   = 1'b0;
  endfunction

  function void add(int epoch, longint unsigned cycle, int percent);
    tg_ready_step_t item;
    item.epoch   = epoch;
    item.cycle   = cycle;
    item.percent = percent;
    schedule.push_back(item);
  endfunction

  function void sample (longint unsigned cycle, logic valid, logic [DATA_W-1:0] data,
                        logic [LANES-1:0] keep, logic last);
    if (!(valid && ready)) return;
    last_activity = cycle;
    $fdisplay(log_fd, "cpu %0d %032x %04x %0d", cycle, data, keep, last);
  endfunction

  function void drive(longint unsigned cycle);
    while (schedule.size() != 0 && epoch_due(
        schedule[0].epoch, cycle, schedule[0].cycle
    )) begin
      percent = schedule[0].percent;
      void'(schedule.pop_front());
    end
    ready = random.percent(percent);
  endfunction
endclass
