// =============================================================================
// jm_tb_bank_probe.sv : window read latency and bank write runs
// =============================================================================

module jm_tb_bank_probe
  import jm_pkg::*;
  import jm_tb_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_FULL
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic       [  CFG.num_ports-1:0] write_valid,
    input logic       [  CFG.num_ports-1:0] write_ready,
    input buf_write_t [  CFG.num_ports-1:0] write_data,
    input logic       [CFG.num_engines-1:0] read_valid,
    input logic       [CFG.num_engines-1:0] read_ready,
    input logic       [CFG.num_engines-1:0] read_data_valid,
    input logic       [     FREE_LANES-1:0] cell_free_valid,
    input logic       [     FREE_LANES-1:0] cell_free_ready,
    input cell_t      [     FREE_LANES-1:0] cell_free
);
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned BANKS = CFG.num_banks;

  typedef struct {
    longint unsigned taken;
    bit              alone;
  } read_item_t;

  longint unsigned             cycle;
  read_item_t                  pending    [   NE] [$];
  longint unsigned             run        [BANKS];
  logic            [BANKS-1:0] written;
  int                          trace = 0;
  string                       trace_path;

  // +BANK_TRACE=FILE lists cell starts, freed cells and read latencies
  initial if ($value$plusargs("BANK_TRACE=%s", trace_path)) trace = $fopen(trace_path, "w");

  // Beat b of cell c is stored in bank (c + b) mod 16, so a cell's beats
  // walk the banks from the one its number gives
  function automatic int unsigned bank_of(buf_write_t write);
    return (int'(write.cell_id) + int'(write.beat)) % BANKS;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      foreach (pending[e]) pending[e].delete();
      foreach (run[b]) run[b] <= 0;
    end else begin
      written = '0;

      // Reads return in order per engine; the bound holds for a read taken
      // with no earlier read of its engine outstanding
      for (int e = 0; e < NE; e++) begin
        if (read_data_valid[e]) begin
          read_item_t item;
          if (pending[e].size() == 0) begin
            jm_report::error($sformatf("engine %0d read data without a read", e));
          end else begin
            item = pending[e].pop_front();
            jm_bank_stats::add_read(item.alone, cycle - item.taken);
            if (trace != 0) $fwrite(trace, "%0d R %0d %0d %0d\n", cycle, e, cycle - item.taken, item.alone);
          end
        end
        if (read_valid[e] && read_ready[e]) pending[e].push_back('{taken: cycle, alone: pending[e].size() == 0});
      end

      // Longest run of cycles with a write to one bank
      for (int p = 0; p < NP; p++) begin
        if (!(write_valid[p] && write_ready[p])) continue;
        written[bank_of(write_data[p])] = 1'b1;
        if (trace != 0 && write_data[p].beat == 0) $fwrite(trace, "%0d W %0d %0d\n", cycle, p, write_data[p].cell_id);
      end
      for (int b = 0; b < BANKS; b++) begin
        if (written[b]) begin
          run[b] <= run[b] + 1;
          jm_bank_stats::add_run(b, run[b] + 1, cycle);
        end else begin
          run[b] <= 0;
        end
      end

      for (int lane = 0; lane < FREE_LANES; lane++) begin
        if (trace != 0 && cell_free_valid[lane] && cell_free_ready[lane])
          $fwrite(trace, "%0d F %0d %0d\n", cycle, lane, cell_free[lane]);
      end
    end
  end
endmodule
