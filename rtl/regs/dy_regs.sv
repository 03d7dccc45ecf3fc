// =============================================================================
// dy_regs.sv : APB register block and job control
// =============================================================================

module dy_regs
  import dy_pkg::*;
#(
    parameter dy_cfg_t Cfg       = DyCfg10bit,
    parameter type     apb_req_t = dy_apb_req_t,
    parameter type     apb_rsp_t = dy_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // PPROT and PSTRB are ignored, every write is a full-word write
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,

    output dy_job_t                             job_o,
    output dy_pic_geom_t                        geom_o,
    output dy_weights_t                         weights_o,
    output dy_thresh_set_t                      thresh_o,
    output dy_lambda_entry_t [NumQpEntries-1:0] lambda_o,

    output logic start_o,
    output logic busy_o,
    input  logic job_done_i,

    input logic     pred_busy_i,
    input logic     axi_error_i,
    input dy_addr_t axi_error_addr_i,

    output logic irq_done_o,
    output logic irq_error_o
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  typedef logic [ApbAddrWidth-1:0] apb_addr_t;
  typedef logic [ApbDataWidth-1:0] apb_data_t;

  // verilog_format: off
  localparam apb_addr_t AddrId           = 12'h000;
  localparam apb_addr_t AddrVersion      = 12'h004;
  localparam apb_addr_t AddrCtrl         = 12'h008;
  localparam apb_addr_t AddrStatus       = 12'h00C;
  localparam apb_addr_t AddrIrqEnable    = 12'h010;
  localparam apb_addr_t AddrIrqStatus    = 12'h014;
  localparam apb_addr_t AddrErrorStatus  = 12'h018;
  localparam apb_addr_t AddrErrorAddrLo  = 12'h01C;
  localparam apb_addr_t AddrJobCycles    = 12'h020;
  localparam apb_addr_t AddrPredBusy     = 12'h024;
  localparam apb_addr_t AddrErrorAddrHi  = 12'h028;
  localparam apb_addr_t AddrLumaBaseLo   = 12'h040;
  localparam apb_addr_t AddrLumaBaseHi   = 12'h044;
  localparam apb_addr_t AddrCbBaseLo     = 12'h048;
  localparam apb_addr_t AddrCbBaseHi     = 12'h04C;
  localparam apb_addr_t AddrCrBaseLo     = 12'h050;
  localparam apb_addr_t AddrCrBaseHi     = 12'h054;
  localparam apb_addr_t AddrLumaStride   = 12'h058;
  localparam apb_addr_t AddrChromaStride = 12'h05C;
  localparam apb_addr_t AddrPicSize      = 12'h060;
  localparam apb_addr_t AddrTileCols     = 12'h064;
  localparam apb_addr_t AddrPicQp        = 12'h068;
  localparam apb_addr_t AddrQpmapBaseLo  = 12'h06C;
  localparam apb_addr_t AddrQpmapBaseHi  = 12'h070;
  localparam apb_addr_t AddrQpmapEn      = 12'h074;
  localparam apb_addr_t AddrJobTag       = 12'h078;
  localparam apb_addr_t AddrTh32         = 12'h080;
  localparam apb_addr_t AddrTh16         = 12'h084;
  localparam apb_addr_t AddrTh8          = 12'h088;
  localparam apb_addr_t AddrWeightFirst  = 12'h0A0;
  localparam apb_addr_t AddrWeightLast   = 12'h0D4;
  localparam apb_addr_t AddrLambdaFirst  = 12'h100;
  localparam apb_addr_t AddrLambdaLast   = 12'h29C;
  // verilog_format: on

  // Configuration registers start here and are locked while BUSY
  localparam apb_addr_t AddrConfigFirst = AddrLumaBaseLo;

  // verilog_format: off
  localparam apb_data_t IdValue      = 32'h4459_494D;
  localparam apb_data_t VersionValue = 32'h0001_0000;
  // verilog_format: on

  // verilog_format: off
  localparam int unsigned NumWeights    = 14;
  localparam int unsigned BaseHiWidth   = AddrWidth - ApbDataWidth;
  localparam int unsigned AlignBits     = 4;
  localparam int unsigned RowBytesWidth = PicDimWidth + 1;
  localparam int unsigned QpMax         = 51;
  localparam int unsigned QpBdOffsetY   = 6 * (Cfg.BitDepth - 8);
  localparam int unsigned MinTileCtus   = 4;
  localparam int unsigned MaxPicDim     = 4096;
  // verilog_format: on

  // A START write lands at least three cycles after the last configuration
  // write, because every APB access has a wait state. The geometry pipeline
  // is two stages deep, so it has settled by then. The counter only guards
  // that assumption.
  localparam int unsigned SettleCycles = 2;

  typedef enum logic [1:0] {
    StIdle  = 2'd0,
    StCheck = 2'd1,
    StRun   = 2'd2
  } state_e;

  typedef struct packed {
    logic error;
    logic done;
  } irq_bits_t;

  typedef struct packed {
    logic axi_response;
    logic start_busy;
    logic descriptor;
  } error_bits_t;

  // ===========================================================================
  // Storage
  // ===========================================================================

  apb_data_t                          luma_base_lo_q;
  logic            [ BaseHiWidth-1:0] luma_base_hi_q;
  apb_data_t                          cb_base_lo_q;
  logic            [ BaseHiWidth-1:0] cb_base_hi_q;
  apb_data_t                          cr_base_lo_q;
  logic            [ BaseHiWidth-1:0] cr_base_hi_q;
  dy_stride_t                         luma_stride_q;
  dy_stride_t                         chroma_stride_q;
  dy_pic_dim_t                        width_q;
  dy_pic_dim_t                        height_q;
  logic            [             2:0] tile_cols_q;
  dy_qp_t                             pic_qp_q;
  apb_data_t                          qpmap_base_lo_q;
  logic            [ BaseHiWidth-1:0] qpmap_base_hi_q;
  logic                               qpmap_en_q;
  dy_tag_t                            job_tag_q;
  dy_thresh_t                         th32_q;
  dy_thresh_t                         th16_q;
  dy_thresh_t                         th8_q;
  dy_weight_t      [  NumWeights-1:0] weight_q;
  dy_lambda_t      [NumQpEntries-1:0] lambda_q;
  dy_lambda_satd_t [NumQpEntries-1:0] lambda_satd_q;

  irq_bits_t                          irq_enable_q;
  irq_bits_t                          irq_status_q;
  irq_bits_t                          irq_pin_q;
  error_bits_t                        error_status_q;
  state_e                             state_q;
  logic                               start_q;
  logic            [             1:0] settle_q;
  apb_data_t                          job_cycles_q;
  apb_data_t                          pred_busy_q;

  logic                               error_seen_q;
  dy_addr_t                           error_addr_q;

  logic                               pready_q;
  apb_data_t                          prdata_q;
  logic                               pslverr_q;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  apb_addr_t                          paddr;
  apb_data_t                          pwdata;
  logic                               access;
  logic                               write;
  logic                               mapped;
  logic                               config_addr;
  logic                               weight_hit;
  logic                               lambda_hit;
  logic            [             3:0] weight_index;
  logic            [             5:0] lambda_index;
  logic                               lambda_satd_sel;
  apb_data_t                          read_data;
  logic                               locked;
  logic                               config_write;
  logic                               write_error;

  assign paddr = apb_req_i.paddr;
  assign pwdata = apb_req_i.pwdata;
  assign access = apb_req_i.psel && apb_req_i.penable && !pready_q;
  assign write = apb_req_i.pwrite;

  assign weight_hit      = (paddr >= AddrWeightFirst) && (paddr <= AddrWeightLast) &&
                           (paddr[1:0] == 2'b00);
  assign lambda_hit      = (paddr >= AddrLambdaFirst) && (paddr <= AddrLambdaLast) &&
                           (paddr[1:0] == 2'b00);
  assign weight_index = 4'((paddr - AddrWeightFirst) >> 2);
  assign lambda_index = 6'((paddr - AddrLambdaFirst) >> 3);
  assign lambda_satd_sel = paddr[2];
  assign config_addr = (paddr >= AddrConfigFirst);

  always_comb begin
    mapped    = 1'b1;
    read_data = '0;
    case (paddr)
      AddrId:           read_data = IdValue;
      AddrVersion:      read_data = VersionValue;
      AddrCtrl:         read_data = '0;
      AddrStatus:       read_data = apb_data_t'(state_q != StIdle);
      AddrIrqEnable:    read_data = apb_data_t'(irq_enable_q);
      AddrIrqStatus:    read_data = apb_data_t'(irq_status_q);
      AddrErrorStatus:  read_data = apb_data_t'(error_status_q);
      AddrErrorAddrLo:  read_data = error_addr_q[ApbDataWidth-1:0];
      AddrJobCycles:    read_data = job_cycles_q;
      AddrPredBusy:     read_data = pred_busy_q;
      AddrErrorAddrHi:  read_data = apb_data_t'(error_addr_q[AddrWidth-1:ApbDataWidth]);
      AddrLumaBaseLo:   read_data = luma_base_lo_q;
      AddrLumaBaseHi:   read_data = apb_data_t'(luma_base_hi_q);
      AddrCbBaseLo:     read_data = cb_base_lo_q;
      AddrCbBaseHi:     read_data = apb_data_t'(cb_base_hi_q);
      AddrCrBaseLo:     read_data = cr_base_lo_q;
      AddrCrBaseHi:     read_data = apb_data_t'(cr_base_hi_q);
      AddrLumaStride:   read_data = apb_data_t'(luma_stride_q);
      AddrChromaStride: read_data = apb_data_t'(chroma_stride_q);
      AddrPicSize:      read_data = {3'b000, height_q, 3'b000, width_q};
      AddrTileCols:     read_data = apb_data_t'(tile_cols_q);
      AddrPicQp:        read_data = apb_data_t'(unsigned'(pic_qp_q));
      AddrQpmapBaseLo:  read_data = qpmap_base_lo_q;
      AddrQpmapBaseHi:  read_data = apb_data_t'(qpmap_base_hi_q);
      AddrQpmapEn:      read_data = apb_data_t'(qpmap_en_q);
      AddrJobTag:       read_data = apb_data_t'(job_tag_q);
      AddrTh32:         read_data = th32_q;
      AddrTh16:         read_data = th16_q;
      AddrTh8:          read_data = th8_q;
      default: begin
        if (weight_hit) begin
          read_data = apb_data_t'(weight_q[weight_index]);
        end else if (lambda_hit && lambda_satd_sel) begin
          read_data = apb_data_t'(lambda_satd_q[lambda_index]);
        end else if (lambda_hit) begin
          read_data = apb_data_t'(lambda_q[lambda_index]);
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign locked       = (state_q != StIdle) && config_addr;
  assign write_error  = !mapped || (write && locked);
  assign config_write = access && write && mapped && config_addr && !locked;

  // ===========================================================================
  // APB response
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q <= access;
      if (access) begin
        prdata_q  <= (write || !mapped) ? '0 : read_data;
        pslverr_q <= write_error;
      end else begin
        prdata_q  <= '0;
        pslverr_q <= 1'b0;
      end
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.prdata  = prdata_q;
    apb_rsp_o.pslverr = pslverr_q;
  end

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      luma_base_lo_q  <= '0;
      luma_base_hi_q  <= '0;
      cb_base_lo_q    <= '0;
      cb_base_hi_q    <= '0;
      cr_base_lo_q    <= '0;
      cr_base_hi_q    <= '0;
      luma_stride_q   <= '0;
      chroma_stride_q <= '0;
      width_q         <= '0;
      height_q        <= '0;
      tile_cols_q     <= '0;
      pic_qp_q        <= '0;
      qpmap_base_lo_q <= '0;
      qpmap_base_hi_q <= '0;
      qpmap_en_q      <= 1'b0;
      job_tag_q       <= '0;
      th32_q          <= '0;
      th16_q          <= '0;
      th8_q           <= '0;
      weight_q        <= '0;
      lambda_q        <= '0;
      lambda_satd_q   <= '0;
    end else if (config_write) begin
      case (paddr)
        AddrLumaBaseLo:   luma_base_lo_q <= pwdata;
        AddrLumaBaseHi:   luma_base_hi_q <= pwdata[BaseHiWidth-1:0];
        AddrCbBaseLo:     cb_base_lo_q <= pwdata;
        AddrCbBaseHi:     cb_base_hi_q <= pwdata[BaseHiWidth-1:0];
        AddrCrBaseLo:     cr_base_lo_q <= pwdata;
        AddrCrBaseHi:     cr_base_hi_q <= pwdata[BaseHiWidth-1:0];
        AddrLumaStride:   luma_stride_q <= pwdata[StrideWidth-1:0];
        AddrChromaStride: chroma_stride_q <= pwdata[StrideWidth-1:0];
        AddrPicSize: begin
          width_q  <= pwdata[PicDimWidth-1:0];
          height_q <= pwdata[16+:PicDimWidth];
        end
        AddrTileCols:     tile_cols_q <= pwdata[2:0];
        AddrPicQp:        pic_qp_q <= pwdata[QpWidth-1:0];
        AddrQpmapBaseLo:  qpmap_base_lo_q <= pwdata;
        AddrQpmapBaseHi:  qpmap_base_hi_q <= pwdata[BaseHiWidth-1:0];
        AddrQpmapEn:      qpmap_en_q <= pwdata[0];
        AddrJobTag:       job_tag_q <= pwdata[TagWidth-1:0];
        AddrTh32:         th32_q <= pwdata;
        AddrTh16:         th16_q <= pwdata;
        AddrTh8:          th8_q <= pwdata;
        default: begin
          if (weight_hit) begin
            weight_q[weight_index] <= pwdata[WeightWidth-1:0];
          end else if (lambda_satd_sel) begin
            lambda_satd_q[lambda_index] <= pwdata[LambdaSatdW-1:0];
          end else begin
            lambda_q[lambda_index] <= pwdata[LambdaWidth-1:0];
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Unit outputs
  // ===========================================================================

  always_comb begin
    job_o.luma_base     = {luma_base_hi_q, luma_base_lo_q};
    job_o.cb_base       = {cb_base_hi_q, cb_base_lo_q};
    job_o.cr_base       = {cr_base_hi_q, cr_base_lo_q};
    job_o.luma_stride   = luma_stride_q;
    job_o.chroma_stride = chroma_stride_q;
    job_o.width         = width_q;
    job_o.height        = height_q;
    job_o.tile_cols     = tile_cols_q;
    job_o.pic_qp        = pic_qp_q;
    job_o.qpmap_base    = {qpmap_base_hi_q, qpmap_base_lo_q};
    job_o.qpmap_en      = qpmap_en_q;
    job_o.job_tag       = job_tag_q;
  end

  assign weights_o.zero         = weight_q[0];
  assign weights_o.nonzero      = weight_q[1];
  assign weights_o.last         = weight_q[2];
  assign weights_o.mag1         = weight_q[3];
  assign weights_o.mag2         = weight_q[4];
  assign weights_o.mag3         = weight_q[5];
  assign weights_o.mag4         = weight_q[6];
  assign weights_o.mpm0         = weight_q[7];
  assign weights_o.mpm12        = weight_q[8];
  assign weights_o.rem          = weight_q[9];
  assign weights_o.split        = weight_q[10];
  assign weights_o.part         = weight_q[11];
  assign weights_o.chroma_dm    = weight_q[12];
  assign weights_o.chroma_other = weight_q[13];

  assign thresh_o.th32          = th32_q;
  assign thresh_o.th16          = th16_q;
  assign thresh_o.th8           = th8_q;

  always_comb begin
    for (int i = 0; i < NumQpEntries; i++) begin
      lambda_o[i].lambda      = lambda_q[i];
      lambda_o[i].lambda_satd = lambda_satd_q[i];
    end
  end

  // ===========================================================================
  // Geometry
  // ===========================================================================

  dy_tile_geom u_tile_geom (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .width_i    (width_q),
      .height_i   (height_q),
      .tile_cols_i(tile_cols_q),
      .geom_o     (geom_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (config_write) begin
      settle_q <= 2'(SettleCycles);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 2'd1;
    end
  end

  // ===========================================================================
  // Descriptor check
  // ===========================================================================

  logic                     size_ok;
  logic                     tiles_ok;
  logic                     columns_ok;
  logic                     qp_ok;
  logic                     align_ok;
  logic                     stride_ok;
  logic                     descriptor_ok;
  logic [RowBytesWidth-1:0] luma_row_bytes;
  logic [RowBytesWidth-1:0] chroma_row_bytes;

  function automatic logic dim_ok(dy_pic_dim_t dim);
    dim_ok = (dim != '0) && (dim <= PicDimWidth'(MaxPicDim)) && (dim[2:0] == 3'b000);
  endfunction

  assign size_ok  = dim_ok(width_q) && dim_ok(height_q);
  assign tiles_ok = (tile_cols_q >= 3'd1) && (tile_cols_q <= 3'(NumTiles));

  always_comb begin
    columns_ok = 1'b1;
    if (tile_cols_q > 3'd1) begin
      for (int t = 0; t < NumTiles; t++) begin
        if ((3'(t) < tile_cols_q) && (geom_o.tile[t].num_cols < 7'(MinTileCtus))) begin
          columns_ok = 1'b0;
        end
      end
    end
  end

  assign qp_ok = ($signed(
      pic_qp_q
  ) >= -$signed(
      QpWidth'(QpBdOffsetY)
  )) && ($signed(
      pic_qp_q
  ) <= $signed(
      QpWidth'(QpMax)
  ));

  assign align_ok = (luma_base_lo_q[AlignBits-1:0] == '0) &&
                    (cb_base_lo_q[AlignBits-1:0] == '0) &&
                    (cr_base_lo_q[AlignBits-1:0] == '0) &&
                    (qpmap_base_lo_q[AlignBits-1:0] == '0) &&
                    (luma_stride_q[AlignBits-1:0] == '0) &&
                    (chroma_stride_q[AlignBits-1:0] == '0);

  // Row size in bytes, two bytes per sample above 8 bits
  if (Cfg.BitDepth > 8) begin : g_wide_rows
    assign luma_row_bytes   = RowBytesWidth'(width_q) << 1;
    assign chroma_row_bytes = RowBytesWidth'(width_q);
  end else begin : g_byte_rows
    assign luma_row_bytes   = RowBytesWidth'(width_q);
    assign chroma_row_bytes = RowBytesWidth'(width_q) >> 1;
  end

  assign stride_ok = (RowBytesWidth'(luma_stride_q) >= luma_row_bytes) &&
                     (RowBytesWidth'(chroma_stride_q) >= chroma_row_bytes);

  assign descriptor_ok = size_ok && tiles_ok && columns_ok && qp_ok && align_ok && stride_ok;

  // ===========================================================================
  // Job control
  // ===========================================================================

  logic        start_write;
  logic        check_done;
  logic        job_start;
  irq_bits_t   irq_set;
  irq_bits_t   irq_clear;
  irq_bits_t   irq_enable_d;
  irq_bits_t   irq_status_d;
  error_bits_t error_set;
  error_bits_t error_clear;

  assign start_write = access && write && (paddr == AddrCtrl) && pwdata[0];
  assign check_done = (state_q == StCheck) && (settle_q == '0);
  assign job_start = check_done && descriptor_ok;

  // START while BUSY is reported but raises no interrupt
  assign error_set.descriptor = check_done && !descriptor_ok;
  assign error_set.start_busy = start_write && (state_q != StIdle);
  assign error_set.axi_response = axi_error_i;

  always_comb begin
    error_clear = '0;
    if (access && write && (paddr == AddrErrorStatus)) begin
      error_clear = error_bits_t'(pwdata[2:0]);
    end
    if (job_start) begin
      error_clear = '1;
    end
  end

  assign irq_set.done = (state_q == StRun) && job_done_i;
  assign irq_set.error = error_set.descriptor || error_set.axi_response;
  assign irq_clear       = (access && write && (paddr == AddrIrqStatus)) ?
                           irq_bits_t'(pwdata[1:0]) : irq_bits_t'('0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      start_q <= 1'b0;
    end else begin
      start_q <= job_start;
      case (state_q)
        StIdle: begin
          if (start_write) begin
            state_q <= StCheck;
          end
        end
        StCheck: begin
          if (check_done) begin
            state_q <= descriptor_ok ? StRun : StIdle;
          end
        end
        StRun: begin
          if (job_done_i) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign irq_enable_d = (access && write && (paddr == AddrIrqEnable)) ?
                        irq_bits_t'(pwdata[1:0]) : irq_enable_q;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_status_q <= '0;
    end else begin
      irq_enable_q <= irq_enable_d;
      irq_status_q <= irq_status_d;
    end
  end

  // Interrupt pins from their own flops, so that a status bit and its enable
  // changing on one edge cannot pulse the pin
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_pin_q <= '0;
    end else begin
      irq_pin_q <= irq_status_d & irq_enable_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_status_q <= '0;
    end else begin
      error_status_q <= (error_status_q & ~error_clear) | error_set;
    end
  end

  // First failing burst of the job, held until the next job starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_seen_q <= 1'b0;
      error_addr_q <= '0;
    end else if (job_start) begin
      error_seen_q <= 1'b0;
      error_addr_q <= '0;
    end else if (axi_error_i && !error_seen_q) begin
      error_seen_q <= 1'b1;
      error_addr_q <= axi_error_addr_i;
    end
  end

  // ===========================================================================
  // Cycle counters
  // ===========================================================================

  // Both count while BUSY is high and wrap at 2^32
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_cycles_q <= '0;
      pred_busy_q  <= '0;
    end else if (state_q == StIdle) begin
      if (start_write) begin
        job_cycles_q <= '0;
        pred_busy_q  <= '0;
      end
    end else begin
      job_cycles_q <= job_cycles_q + apb_data_t'(1);
      pred_busy_q  <= pred_busy_q + apb_data_t'(pred_busy_i);
    end
  end

  assign start_o     = start_q;
  assign busy_o      = (state_q != StIdle);
  assign irq_done_o  = irq_pin_q.done;
  assign irq_error_o = irq_pin_q.error;

`ifndef SYNTHESIS
  a_pready_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_q |=> !pready_q);
  a_pready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        pready_q |-> apb_req_i.psel && apb_req_i.penable);
  a_addr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |=> $stable(apb_req_i.paddr));
  a_settled_at_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        (state_q == StCheck) |-> (settle_q == '0));
  a_start_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_q |=> !start_q);
  a_done_while_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_done_i |-> (state_q == StRun));
  a_pred_within_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pred_busy_q <= job_cycles_q);
  a_locked_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |=> $stable(job_o));
  a_start_busy_no_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        error_set.start_busy && !error_set.descriptor &&
                                        !error_set.axi_response && !irq_status_q.error
                                        |=> !irq_status_q.error);
  a_error_irq_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      irq_status_q.error
  ) |-> $past(
      error_set.descriptor || error_set.axi_response
  ));
  a_busy_start_ignored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        error_set.start_busy && (state_q == StRun) && !job_done_i
                                        |=> (state_q == StRun) && !start_q);
  a_no_axi_error_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start |-> !axi_error_i);
  a_job_start_clears_errors :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        job_start |=> (error_status_q == '0) && !error_seen_q &&
                                                      (error_addr_q == '0));
  a_error_addr_zero_until_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !error_seen_q |-> (error_addr_q == '0));
  a_error_addr_first_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_seen_q && !job_start |=> $stable(
      error_addr_q
  ));
  a_irq_pins_follow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_pin_q == (irq_status_q & irq_enable_q));
  a_axi_error_recorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        axi_error_i |=> error_status_q.axi_response && error_seen_q);
`endif

endmodule
