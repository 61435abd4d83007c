// One frame from the stimulus file
class tg_tb_frame;
  int id;
  int port;
  int epoch;
  longint unsigned cycle;
  int lane;
  int code_error;
  byte unsigned data[];

  function new(int id, int port, int epoch, longint unsigned cycle, int lane, int code_error);
    this.id = id;
    this.port = port;
    this.epoch = epoch;
    this.cycle = cycle;
    this.lane = lane;
    this.code_error = code_error;
  endfunction

  function bit due(longint unsigned now);
    return epoch_due(epoch, now, cycle);
  endfunction
endclass
