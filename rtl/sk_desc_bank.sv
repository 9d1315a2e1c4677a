module sk_desc_bank
  import sk_pkg::*;
#(
    parameter int ENTRIES = 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic        [ENTRIES-1:0] i_write,
    input  descriptor_t               i_descriptor,
    input  logic        [ENTRIES-1:0] i_point,
    input  logic        [ENTRIES-1:0] i_apply,
    output logic        [ENTRIES-1:0] o_arch_select,
    output logic        [ENTRIES-1:0] o_root_select,
    output desc_state_t               o_state      [ENTRIES],
    output descriptor_t               o_visible    [ENTRIES]
);

  localparam int BANKS = 2;

  descriptor_t desc_r[ENTRIES][BANKS];
  logic [BANKS-1:0] valid_r[ENTRIES];
  logic [ENTRIES-1:0] arch_select_r;
  logic [ENTRIES-1:0] root_select_r;
  logic [ENTRIES-1:0] armed_r;

  // descriptor banks, written only in the shadow bank
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (i_write[entry] && 32'(!arch_select_r[entry]) == bank) begin
          desc_r[entry][bank] <= i_descriptor;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (!i_rst_n) begin
          valid_r[entry][bank] <= 1'b0;
        end else if (i_write[entry] && 32'(!arch_select_r[entry]) == bank) begin
          valid_r[entry][bank] <= i_descriptor.valid;
        end
      end
    end
  end

  // select and armed bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arch_select_r <= '0;
      root_select_r <= '0;
      armed_r <= '0;
    end else begin
      arch_select_r <= arch_select_r ^ i_point;
      root_select_r <= (root_select_r & ~i_apply) | (arch_select_r & i_apply);
      armed_r <= (armed_r | i_write) & ~i_point;
    end
  end

  assign o_arch_select = arch_select_r;
  assign o_root_select = root_select_r;

  // register queries against the architectural select, the root sample against the root select
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      o_state[entry].armed = armed_r[entry];
      o_state[entry].shadow_valid = valid_r[entry][!arch_select_r[entry]];
      o_state[entry].shadow_region = desc_r[entry][!arch_select_r[entry]].region;
      o_state[entry].active_valid = valid_r[entry][arch_select_r[entry]];
      o_state[entry].active_region = desc_r[entry][arch_select_r[entry]].region;
      o_visible[entry] = desc_r[entry][root_select_r[entry]];
      o_visible[entry].valid = valid_r[entry][root_select_r[entry]];
    end
  end

`ifndef SYNTHESIS
  a_no_write_to_visible_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_write & ~(arch_select_r ^ root_select_r)) == i_write);
`endif

endmodule
