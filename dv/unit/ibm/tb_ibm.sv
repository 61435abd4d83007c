// Unit testbench of the ingress buffer manager: a port instance and the CPU
// port instance, each with its own traffic, arbiter and model
`timescale 1ns / 1ps

module tb_ibm;
  import tg_pkg::*;

  tb_ibm_port #(.DUT_PORT(0)) u_port ();
  tb_ibm_port #(.DUT_PORT(CPU_PORT)) u_cpu ();

  initial begin
    wait (u_port.done && u_cpu.done);
    $display("ibm: %0d passed, %0d failed", u_port.passed + u_cpu.passed,
             u_port.failed + u_cpu.failed);
    if (u_port.failed + u_cpu.failed != 0) begin
      $fatal(1, "tb_ibm: failures");
    end
    $finish;
  end

endmodule
