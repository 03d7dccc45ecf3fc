// =============================================================================
// dy_tb_apb_agent.svh : APB requester, register programming and polling
// =============================================================================

class dy_tb_apb_agent;

  // Register addresses
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegVersion = 12'h004;
  localparam bit [11:0] RegCtrl = 12'h008;
  localparam bit [11:0] RegStatus = 12'h00C;
  localparam bit [11:0] RegIrqEnable = 12'h010;
  localparam bit [11:0] RegIrqStatus = 12'h014;
  localparam bit [11:0] RegErrorStatus = 12'h018;
  localparam bit [11:0] RegErrorAddrLo = 12'h01C;
  localparam bit [11:0] RegJobCycles = 12'h020;
  localparam bit [11:0] RegPredBusy = 12'h024;
  localparam bit [11:0] RegErrorAddrHi = 12'h028;
  localparam bit [11:0] RegLumaBaseLo = 12'h040;
  localparam bit [11:0] RegLumaBaseHi = 12'h044;
  localparam bit [11:0] RegCbBaseLo = 12'h048;
  localparam bit [11:0] RegCbBaseHi = 12'h04C;
  localparam bit [11:0] RegCrBaseLo = 12'h050;
  localparam bit [11:0] RegCrBaseHi = 12'h054;
  localparam bit [11:0] RegLumaStride = 12'h058;
  localparam bit [11:0] RegChromaStride = 12'h05C;
  localparam bit [11:0] RegPicSize = 12'h060;
  localparam bit [11:0] RegTileCols = 12'h064;
  localparam bit [11:0] RegPicQp = 12'h068;
  localparam bit [11:0] RegQpmapBaseLo = 12'h06C;
  localparam bit [11:0] RegQpmapBaseHi = 12'h070;
  localparam bit [11:0] RegQpmapEn = 12'h074;
  localparam bit [11:0] RegJobTag = 12'h078;
  localparam bit [11:0] RegTh32 = 12'h080;
  localparam bit [11:0] RegTh16 = 12'h084;
  localparam bit [11:0] RegTh8 = 12'h088;
  localparam bit [11:0] RegWeights = 12'h0A0;
  localparam bit [11:0] RegLambda = 12'h100;

  localparam int unsigned ReadyTimeout = 16;

  virtual dy_tb_apb_if vif;
  int unsigned         errors;
  int unsigned         accesses;

  function new(virtual dy_tb_apb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.cb.psel    <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite  <= 1'b0;
    vif.cb.paddr   <= '0;
    vif.cb.pwdata  <= '0;
  endfunction

  // ===========================================================================
  // One transfer
  // ===========================================================================

  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr);
    int unsigned waited;
    vif.cb.psel    <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite  <= write;
    vif.cb.paddr   <= addr;
    vif.cb.pwdata  <= wdata;
    @(vif.cb);
    vif.cb.penable <= 1'b1;
    waited = 0;
    do begin
      @(vif.cb);
      waited++;
      if (waited > ReadyTimeout) begin
        $display("ERROR: %s", $sformatf("APB: no PREADY within %0d cycles at %h", ReadyTimeout,
                                        addr));
        errors++;
        break;
      end
    end while (!vif.cb.pready);
    rdata  = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    accesses++;
    idle();
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit expect_error = 0);
    bit [31:0] unused;
    bit        slverr;
    transfer(1'b1, addr, data, unused, slverr);
    if (slverr != expect_error) begin
      $display("ERROR: %s", $sformatf("APB: write %h = %h PSLVERR %0d, expected %0d", addr, data,
                                      slverr, expect_error));
      errors++;
    end
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 0);
    bit slverr;
    transfer(1'b0, addr, '0, data, slverr);
    if (slverr != expect_error) begin
      $display("ERROR: %s", $sformatf("APB: read %h PSLVERR %0d, expected %0d", addr, slverr,
                                      expect_error));
      errors++;
    end
  endtask

  task check(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    read(addr, data);
    if (data !== expected) begin
      $display("ERROR: %s", $sformatf("APB: %s at %h reads %h, expected %h", what, addr, data,
                                      expected));
      errors++;
    end
  endtask

  // ===========================================================================
  // Job programming
  // ===========================================================================

  task program_job(dy_tb_job job);
    bit [WeightWidth-1:0] list[14];
    write(RegLumaBaseLo, job.luma_base[31:0]);
    write(RegLumaBaseHi, 32'(job.luma_base[39:32]));
    write(RegCbBaseLo, job.cb_base[31:0]);
    write(RegCbBaseHi, 32'(job.cb_base[39:32]));
    write(RegCrBaseLo, job.cr_base[31:0]);
    write(RegCrBaseHi, 32'(job.cr_base[39:32]));
    write(RegLumaStride, 32'(job.luma_stride));
    write(RegChromaStride, 32'(job.chroma_stride));
    write(RegPicSize, (32'(job.height) << 16) | 32'(job.width));
    write(RegTileCols, 32'(job.tile_cols));
    write(RegPicQp, 32'(job.pic_qp) & 32'h7F);
    write(RegQpmapBaseLo, job.qpmap_base[31:0]);
    write(RegQpmapBaseHi, 32'(job.qpmap_base[39:32]));
    write(RegQpmapEn, 32'(job.qpmap_en));
    write(RegJobTag, 32'(job.job_tag));
    write(RegTh32, job.thresh.th32);
    write(RegTh16, job.thresh.th16);
    write(RegTh8, job.thresh.th8);

    list = '{
        job.weights.zero,
        job.weights.nonzero,
        job.weights.last,
        job.weights.mag1,
        job.weights.mag2,
        job.weights.mag3,
        job.weights.mag4,
        job.weights.mpm0,
        job.weights.mpm12,
        job.weights.rem,
        job.weights.split,
        job.weights.part,
        job.weights.chroma_dm,
        job.weights.chroma_other
    };
    foreach (list[i]) write(RegWeights + 12'(4 * i), 32'(list[i]));

    for (int qp = 0; qp < NumQpEntries; qp++) begin
      write(RegLambda + 12'(8 * qp), 32'(job.lambda[qp].lambda));
      write(RegLambda + 12'(8 * qp + 4), 32'(job.lambda[qp].lambda_satd));
    end
  endtask

  // Read back the descriptor and a sample of the lambda table
  task check_program(dy_tb_job job);
    check(RegPicSize, (32'(job.height) << 16) | 32'(job.width), "PIC_SIZE");
    check(RegLumaStride, 32'(job.luma_stride), "LUMA_STRIDE");
    check(RegLumaBaseHi, 32'(job.luma_base[39:32]), "LUMA_BASE_HI");
    check(RegJobTag, 32'(job.job_tag), "JOB_TAG");
    check(RegTh32, job.thresh.th32, "TH32");
    check(RegWeights + 12'h34, 32'(job.weights.chroma_other), "W_COTHER");
    check(RegLambda + 12'(8 * 51), 32'(job.lambda[51].lambda), "LAMBDA[51]");
    check(RegLambda + 12'(8 * 51 + 4), 32'(job.lambda[51].lambda_satd), "LAMBDA_SATD[51]");
  endtask

  task start(bit [1:0] irq_enable = 2'b11);
    write(RegIrqEnable, 32'(irq_enable));
    write(RegCtrl, 32'h1);
  endtask

  // ERROR_STATUS fields
  localparam bit [31:0] ErrorDescriptor = 32'h1;
  localparam bit [31:0] ErrorStartBusy = 32'h2;
  localparam bit [31:0] ErrorAxiResponse = 32'h4;

  task check_error_status(bit [31:0] expected, string what);
    check(RegErrorStatus, expected, {"ERROR_STATUS ", what});
  endtask

  task check_error_addr(bit [39:0] expected, string what);
    check(RegErrorAddrLo, expected[31:0], {"ERROR_ADDR_LO ", what});
    check(RegErrorAddrHi, 32'(expected[39:32]), {"ERROR_ADDR_HI ", what});
  endtask

  // ===========================================================================
  // Field widths of the register map
  // ===========================================================================

  // Read-back mask of an RW register, zero for any other address
  function bit [31:0] field_mask(bit [11:0] addr);
    if (addr >= RegLambda && addr < RegLambda + 12'(8 * NumQpEntries)) begin
      return addr[2] ? 32'h000F_FFFF : 32'h0FFF_FFFF;
    end
    if (addr >= RegWeights && addr <= RegWeights + 12'h34 && addr[1:0] == 2'b00)
      return 32'h0000_0FFF;
    case (addr)
      RegIrqEnable:    return 32'h0000_0003;
      RegLumaBaseLo:   return 32'hFFFF_FFFF;
      RegLumaBaseHi:   return 32'h0000_00FF;
      RegCbBaseLo:     return 32'hFFFF_FFFF;
      RegCbBaseHi:     return 32'h0000_00FF;
      RegCrBaseLo:     return 32'hFFFF_FFFF;
      RegCrBaseHi:     return 32'h0000_00FF;
      RegLumaStride:   return 32'h0000_FFFF;
      RegChromaStride: return 32'h0000_FFFF;
      RegPicSize:      return 32'h1FFF_1FFF;
      RegTileCols:     return 32'h0000_0007;
      RegPicQp:        return 32'h0000_007F;
      RegQpmapBaseLo:  return 32'hFFFF_FFFF;
      RegQpmapBaseHi:  return 32'h0000_00FF;
      RegQpmapEn:      return 32'h0000_0001;
      RegJobTag:       return 32'h0000_000F;
      RegTh32:         return 32'hFFFF_FFFF;
      RegTh16:         return 32'hFFFF_FFFF;
      RegTh8:          return 32'hFFFF_FFFF;
      default:         return 32'h0;
    endcase
  endfunction

  // Highest bit of every field of an RW register
  function bit [31:0] field_tops(bit [11:0] addr);
    bit [31:0] mask;
    mask = field_mask(addr);
    return mask & ~(mask >> 1);
  endfunction

  // Every RW register of the descriptor, the thresholds, weights and lambda
  // table, in address order
  function void rw_registers(output bit [11:0] list[$]);
    list.delete();
    for (int addr = RegLumaBaseLo; addr < RegLambda + 8 * NumQpEntries; addr += 4) begin
      if (field_mask(12'(addr)) != 0) list.push_back(12'(addr));
    end
  endfunction

  task busy(output bit value);
    bit [31:0] data;
    read(RegStatus, data);
    value = data[0];
  endtask

endclass
