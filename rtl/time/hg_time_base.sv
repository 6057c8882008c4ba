module hg_time_base
  import hg_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  input  hg_cycle_ns_t                  cycle_len_ns_i,
  input  logic [63:0]                   increment_i,
  input  logic                          synced_i,
  input  logic                          step_valid_i,
  input  hg_ns_t                        step_ns_i,
  input  logic                          set_valid_i,
  input  hg_ns_t                        set_ns_i,

  input  hg_count_t [HG_MAC_PORTS-1:0]  rx_count_gray_i,
  input  logic [HG_MAC_PORTS-1:0]       rx_active_i,
  input  hg_count_t                     tx_count_gray_i,
  input  logic                          tx_active_i,

  output hg_timebus_t                   timebus_o,
  output hg_obs_t [HG_MAC_PORTS-1:0]    rx_obs_o,
  output hg_obs_t                       tx_obs_o
);

endmodule
