// ============================================================================
// bmj_tb_apb_agent.svh
// APB4 master with write, read and expect_error tasks
// ============================================================================

class bmj_tb_apb_agent;
  virtual bmj_tb_apb_if vif;
  bmj_tb_cfg            cfg;
  semaphore             bus;
  int                   transfers;
  int                   max_commit_wait;
  localparam int TIMEOUT_CLOCKS = 1000;

  function new(virtual bmj_tb_apb_if vif, bmj_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    bus      = new(1);
  endfunction

  task idle();
    vif.cb.psel    <= 0;
    vif.cb.penable <= 0;
    vif.cb.pwrite  <= 0;
    vif.cb.paddr   <= 0;
    vif.cb.pwdata  <= 0;
    vif.cb.pstrb   <= 0;
    vif.cb.pprot   <= 0;
  endtask

  // One transfer, starting with its setup phase in the next clock. The
  // caller is synchronized to the clocking block. Returns the edge at which
  // the access completed.
  task raw(input bit write, input bit [11:0] address, input bit [31:0] wdata,
           input bit [3:0] strobe, output bit [31:0] rdata, output bit error, output int waits,
           output longint done_edge);
    bit is_commit;
    vif.cb.psel    <= 1;
    vif.cb.penable <= 0;
    vif.cb.pwrite  <= write;
    vif.cb.paddr   <= address;
    vif.cb.pwdata  <= write ? wdata : $urandom;
    vif.cb.pstrb   <= write ? strobe : 4'h0;
    vif.cb.pprot   <= 3'($urandom);
    @(vif.cb);
    vif.cb.penable <= 1;
    waits = 0;
    forever begin
      @(vif.cb);
      if (vif.cb.pready) break;
      waits++;
      if (waits > TIMEOUT_CLOCKS) begin
        tb_error($sformatf("APB 0x%03h: no pready after %0d clocks", address, waits));
        break;
      end
    end
    done_edge = edge_now();
    rdata     = vif.cb.prdata;
    error     = vif.cb.pslverr;
    vif.cb.psel    <= 0;
    vif.cb.penable <= 0;
    transfers++;

    // Only a COMMIT behind a pending set may wait, for one block at most
    is_commit = write && address[11:8] != 0 && address[7:0] == CH_CMD && strobe[0] && wdata[1];
    if (is_commit && waits > max_commit_wait) max_commit_wait = waits;
    if (!is_commit && waits != 0)
      tb_error($sformatf("APB 0x%03h: %0d wait states", address, waits));
    // A held COMMIT waits two clocks at most, and never in the small build
    if (is_commit && waits > ((cfg.block_clocks == 1) ? 0 : 2)) begin
      tb_error($sformatf("COMMIT 0x%03h waited %0d clocks", address, waits));
    end
  endtask

  task access (input bit write, input bit [11:0] address, input bit [31:0] wdata,
               input bit [3:0] strobe, input expect_e expectation, output bit [31:0] rdata,
               output bit error, output longint done_edge);
    int waits;
    bus.get(1);
    raw(write, address, wdata, strobe, rdata, error, waits, done_edge);
    bus.put(1);
    if ((expectation == EXP_OK && error) || (expectation == EXP_ERR && !error)) begin
      tb_error($sformatf(
               "APB %s 0x%03h: pslverr %0d, test expected %s",
               write ? "write" : "read",
               address,
               error,
               expectation.name()
               ));
    end
  endtask

  task write(bit [11:0] address, bit [31:0] wdata, bit [3:0] strobe = 4'hF,
             expect_e expectation = EXP_OK);
    bit     [31:0] rdata;
    bit            error;
    longint        done_edge;
    access (1, address, wdata, strobe, expectation, rdata, error, done_edge);
  endtask

  task read(input bit [11:0] address, output bit [31:0] rdata, input expect_e expectation = EXP_OK);
    bit     error;
    longint done_edge;
    access (0, address, 0, 4'h0, expectation, rdata, error, done_edge);
  endtask

  task expect_error(bit write, bit [11:0] address, bit [31:0] wdata = 0);
    bit     [31:0] rdata;
    bit            error;
    longint        done_edge;
    access (write, address, wdata, 4'hF, EXP_ERR, rdata, error, done_edge);
  endtask

  // A transfer whose access completes exactly at edge target. The bus is
  // taken before waiting, so the target must be at least three edges away.
  task access_at(input longint target, input bit write, input bit [11:0] address,
                 input bit [31:0] wdata, input expect_e expectation, output bit [31:0] rdata,
                 output bit error);
    int     waits;
    longint done_edge;
    bus.get(1);
    if (edge_now() > target - 2)
      tb_error($sformatf("APB access for edge %0d started late", target));
    while (edge_now() < target - 2) @(vif.cb);
    raw(write, address, wdata, 4'hF, rdata, error, waits, done_edge);
    bus.put(1);
    if (done_edge != target)
      tb_error($sformatf("APB 0x%03h completed at %0d, planned %0d", address, done_edge, target));
    if ((expectation == EXP_OK && error) || (expectation == EXP_ERR && !error)) begin
      tb_error($sformatf(
               "APB %s 0x%03h at edge %0d: pslverr %0d, test expected %s",
               write ? "write" : "read",
               address,
               done_edge,
               error,
               expectation.name()
               ));
    end
  endtask
endclass
