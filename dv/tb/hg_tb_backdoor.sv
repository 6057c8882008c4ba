// Counter rows and continuous time start at zero after a core reset, and a
// carry into their high words takes about a second of traffic, so tests load
// values close to a carry straight into the storage models here. A test
// writes the value into the control interface and bumps load_count on a
// falling core clock edge, so the write falls between two updates. A row is
// loaded only while nothing is counted in it, because an update in flight
// would write back the old value.
module hg_tb_backdoor (
    hg_tb_ctrl_if ctrl
);
  timeunit 1ps; timeprecision 1fs;

  import hg_tb_pkg::*;

  always @(ctrl.load_count) begin
    case (ctrl.load_target)
      LoadIngress:
      hg_tb_top.dut.u_mgmt.u_counters.u_in_counters.u_ram.mem[ctrl.load_row] = ctrl.load_value[127:0];
      LoadEgress:
      hg_tb_top.dut.u_mgmt.u_counters.u_eg_counters.u_ram.mem[ctrl.load_row] = ctrl.load_value[127:0];
      LoadStream:
      hg_tb_top.dut.u_mgmt.u_counters.u_stream_counters.u_ram.mem[ctrl.load_row] = ctrl.load_value;

      // The accumulator keeps its fraction, and both pending carries are
      // cleared because the loaded words already hold the whole ns.
      // Continuous time never steps in the design, and the ingress ports
      // check a kept receive observation against it, so the design's
      // assertions are off for the 20 ns in which the load settles.
      LoadContinuous: begin
        $assertoff(0, hg_tb_top.dut);
        hg_tb_top.dut.u_time_base.continuous_q.high = ctrl.load_value[63:32];
        hg_tb_top.dut.u_time_base.continuous_q.carry_high = 1'b0;
        hg_tb_top.dut.u_time_base.continuous_q.low = ctrl.load_value[31:0];
        hg_tb_top.dut.u_time_base.continuous_q.carry_low = 1'b0;
        #20ns;
        $asserton(0, hg_tb_top.dut);
      end
      default: tb_error($sformatf("backdoor load of unknown target %0d", ctrl.load_target));
    endcase
  end
endmodule
