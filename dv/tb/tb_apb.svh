// REGISTER MAP
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_CTRL = 12'h004;
localparam bit [11:0] REG_MODE_REQ = 12'h008;
localparam bit [11:0] REG_STATUS = 12'h00C;
localparam bit [11:0] REG_WRR = 12'h010;
localparam bit [11:0] REG_REPLAY_TIMEOUT = 12'h014;
localparam bit [11:0] REG_REPLAY_LIMIT = 12'h018;
localparam bit [11:0] REG_LANE_STATUS = 12'h01C;
localparam bit [11:0] REG_REPAIR_THRESH = 12'h020;
localparam bit [11:0] REG_IRQ_STATUS = 12'h030;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h034;
localparam bit [11:0] REG_CNT_CORRECTED = 12'h040;
localparam bit [11:0] REG_CNT_UNCORR = 12'h044;
localparam bit [11:0] REG_CNT_CRC_FAIL = 12'h048;
localparam bit [11:0] REG_CNT_REPLAY = 12'h04C;
localparam bit [11:0] REG_CNT_LL_POISON = 12'h050;
localparam bit [11:0] REG_CNT_BAD_ACK = 12'h054;
localparam bit [11:0] REG_CNT_STREAM_DROP = 12'h058;
localparam bit [11:0] REG_CNT_LL_FLUSH = 12'h05C;
localparam bit [11:0] REG_CNT_RETRAIN = 12'h060;
localparam bit [11:0] REG_CNT_LANE_ERR = 12'h080;

localparam bit [31:0] ID_VALUE = 32'h4B44_0100;

localparam int LS_UP = 4;

class kd_apb_req;
  bit write;
  bit [11:0] addr;
  bit [31:0] wdata;
  bit [3:0] strb;
  bit [31:0] rdata;
  bit slverr;
  bit done;
  bit aborted;
  longint unsigned t_start;
  longint unsigned t_done;
endclass

// APB4 requester; one access at a time, tests queue accesses and wait for them
class kd_apb_agent;
  string name;
  virtual kd_tb_if vif;
  kd_apb_req q[$];
  kd_apb_req cur;
  int phase;  // 0 idle, 1 setup driven, 2 access driven, 3 completed
  int unsigned n_access;

  function new(string name, virtual kd_tb_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function void drive();
    if (!vif.rst_n) begin
      if (cur != null) begin
        cur.aborted = 1;
        cur.done = 1;
        cur = null;
      end
      phase = 0;
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 0;
      vif.pwdata = 0;
      vif.pstrb = 0;
      vif.pprot = 0;
      return;
    end
    if (phase == 1) begin
      vif.penable = 1;
      phase = 2;
      return;
    end
    if (phase == 2) return;
    // idle or just completed: next setup phase
    if (q.size() > 0) begin
      cur = q.pop_front();
      cur.t_start = tb_cycle;
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = cur.write;
      vif.paddr = cur.addr;
      vif.pwdata = cur.write ? cur.wdata : 32'h0;
      vif.pstrb = cur.write ? cur.strb : 4'h0;
      vif.pprot = 3'b000;
      phase = 1;
    end else begin
      cur = null;
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 0;
      vif.pwdata = 0;
      vif.pstrb = 0;
      vif.pprot = 0;
      phase = 0;
    end
  endfunction

  function void observe();
    if (phase == 2 && vif.rst_n && vif.pready) begin
      cur.rdata  = vif.prdata;
      cur.slverr = vif.pslverr;
      cur.done   = 1;
      cur.t_done = tb_cycle;
      n_access++;
      phase = 3;
    end
  endfunction

  task access (kd_apb_req r);
    q.push_back(r);
    while (!r.done) @(posedge vif.clk);
    if (r.aborted) tb_note($sformatf("%s: access to %03h cut by reset", name, r.addr));
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit expect_err = 0);
    kd_apb_req r;
    r = new();
    r.write = 1;
    r.addr = addr;
    r.wdata = data;
    r.strb = 4'hF;
    access (r);
    if (!r.aborted && r.slverr != expect_err)
      tb_error($sformatf("%s: write %03h = %08h answered PSLVERR=%0d", name, addr, data, r.slverr));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 0);
    kd_apb_req r;
    r = new();
    r.write = 0;
    r.addr = addr;
    r.strb = 0;
    access (r);
    data = r.rdata;
    if (!r.aborted && r.slverr != expect_err)
      tb_error($sformatf("%s: read %03h answered PSLVERR=%0d", name, addr, r.slverr));
  endtask
endclass
