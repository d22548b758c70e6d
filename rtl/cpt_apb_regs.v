module cpt_apb_regs (
    clk,
    rst_n,
    // apb4 slave
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    // register outputs
    reg_tex_base,
    reg_smp_base,
    inv_tex,
    inv_smp,
    inv_texel,
    reg_param,
    // status and error events
    slots_used,
    err_tex_read,
    err_smp_read,
    err_tex_bad,
    err_smp_bad,
    err_fill
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  // register offsets
  localparam [CPT_APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam [CPT_APB_ADDR_W-1:0] REG_TEX_BASE = 12'h004;
  localparam [CPT_APB_ADDR_W-1:0] REG_SMP_BASE = 12'h008;
  localparam [CPT_APB_ADDR_W-1:0] REG_INVALIDATE = 12'h00C;
  localparam [CPT_APB_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam [CPT_APB_ADDR_W-1:0] REG_ERROR = 12'h014;
  localparam [CPT_APB_ADDR_W-1:0] REG_PARAM0 = 12'h020;
  localparam [CPT_APB_ADDR_W-1:0] REG_PARAM1 = 12'h024;
  localparam [CPT_APB_ADDR_W-1:0] REG_PARAM2 = 12'h028;
  localparam [CPT_APB_ADDR_W-1:0] REG_PARAM3 = 12'h02C;

  // reset values
  localparam [CPT_APB_DATA_W-1:0] ID_VALUE = 32'h4350_5401;
  localparam [CPT_PARAM_W-1:0] PARAM0_RESET = 32'h9264_A4F8;
  localparam [CPT_PARAM_W-1:0] PARAM1_RESET = 32'h95C5_34F8;
  localparam [CPT_PARAM_W-1:0] PARAM_NEUTRAL_RESET = 32'h1004_0100;

  // parameter set fields
  localparam PARAM_SETS = CPT_PARAM_SETS;
  localparam FACTOR_W = 10;
  localparam LENGTH_LSB = 0;
  localparam BLUR_LSB = 10;
  localparam ALIAS_LSB = 20;
  localparam RESERVED_BIT = 30;
  localparam RULE_BIT = 31;

  // error bits
  localparam ERROR_W = 5;
  localparam STATUS_BUSY_BIT = 8;

  input clk;
  input rst_n;
  // apb4 slave
  input s_apb_psel;
  input s_apb_penable;
  input s_apb_pwrite;
  input [CPT_APB_ADDR_W-1:0] s_apb_paddr;
  input [CPT_APB_DATA_W-1:0] s_apb_pwdata;
  input [3:0] s_apb_pstrb;
  // protection attributes are not checked
  // verilator lint_off UNUSEDSIGNAL
  input [2:0] s_apb_pprot;
  // verilator lint_on UNUSEDSIGNAL
  output [CPT_APB_DATA_W-1:0] s_apb_prdata;
  output s_apb_pready;
  output s_apb_pslverr;
  // register outputs
  output [CPT_TABLE_BASE_W-1:0] reg_tex_base;
  output [CPT_TABLE_BASE_W-1:0] reg_smp_base;
  output inv_tex;
  output inv_smp;
  output inv_texel;
  output [CPT_PARAMS_W-1:0] reg_param;
  // status and error events
  input [CPT_SLOT_COUNT_W-1:0] slots_used;
  input err_tex_read;
  input err_smp_read;
  input err_tex_bad;
  input err_smp_bad;
  input err_fill;

  // address decode
  wire apb_hit_id = (s_apb_paddr == REG_ID);
  wire apb_hit_tex_base = (s_apb_paddr == REG_TEX_BASE);
  wire apb_hit_smp_base = (s_apb_paddr == REG_SMP_BASE);
  wire apb_hit_invalidate = (s_apb_paddr == REG_INVALIDATE);
  wire apb_hit_status = (s_apb_paddr == REG_STATUS);
  wire apb_hit_error = (s_apb_paddr == REG_ERROR);
  wire [PARAM_SETS-1:0] apb_hit_param;

  assign apb_hit_param[0] = (s_apb_paddr == REG_PARAM0);
  assign apb_hit_param[1] = (s_apb_paddr == REG_PARAM1);
  assign apb_hit_param[2] = (s_apb_paddr == REG_PARAM2);
  assign apb_hit_param[3] = (s_apb_paddr == REG_PARAM3);

  wire apb_hit_any = apb_hit_id || apb_hit_tex_base || apb_hit_smp_base || apb_hit_invalidate ||
      apb_hit_status || apb_hit_error || (|apb_hit_param);
  wire apb_hit_read_only = apb_hit_id || apb_hit_status;

  // write checks
  wire apb_factor_zero = (s_apb_pwdata[LENGTH_LSB+:FACTOR_W] == {FACTOR_W{1'b0}}) ||
      (s_apb_pwdata[BLUR_LSB+:FACTOR_W] == {FACTOR_W{1'b0}}) ||
      (s_apb_pwdata[ALIAS_LSB+:FACTOR_W] == {FACTOR_W{1'b0}});
  wire apb_strobe_partial = (s_apb_pstrb != 4'b1111);
  wire apb_write_refused = apb_strobe_partial || apb_hit_read_only ||
      ((|apb_hit_param) && apb_factor_zero);
  wire apb_refused = !apb_hit_any || (s_apb_pwrite && apb_write_refused);

  // access completion
  reg apb_ready_q;
  wire apb_access = s_apb_psel && s_apb_penable && apb_ready_q;
  wire apb_write = apb_access && s_apb_pwrite && !apb_refused;

  // registers
  reg [CPT_TABLE_BASE_W-1:0] tex_base_q;
  reg [CPT_TABLE_BASE_W-1:0] smp_base_q;
  reg [CPT_PARAM_W-1:0] param_q[0:PARAM_SETS-1];
  reg [ERROR_W-1:0] error_q;
  reg inv_tex_q;
  reg inv_smp_q;
  reg inv_texel_q;

  wire [ERROR_W-1:0] error_set = {err_fill, err_smp_bad, err_tex_bad, err_smp_read, err_tex_read};
  wire [ERROR_W-1:0] error_clear = (apb_write && apb_hit_error) ? s_apb_pwdata[ERROR_W-1:0] :
      {ERROR_W{1'b0}};
  wire [CPT_PARAM_W-1:0] param_written = {
    s_apb_pwdata[RULE_BIT], 1'b0, s_apb_pwdata[RESERVED_BIT-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tex_base_q <= {CPT_TABLE_BASE_W{1'b0}};
      smp_base_q <= {CPT_TABLE_BASE_W{1'b0}};
      error_q <= {ERROR_W{1'b0}};
      inv_tex_q <= 1'b0;
      inv_smp_q <= 1'b0;
      inv_texel_q <= 1'b0;
    end else begin
      if (apb_write && apb_hit_tex_base) begin
        tex_base_q <= s_apb_pwdata;
      end
      if (apb_write && apb_hit_smp_base) begin
        smp_base_q <= s_apb_pwdata;
      end
      error_q <= (error_q & ~error_clear) | error_set;
      inv_tex_q <= apb_write && apb_hit_invalidate && s_apb_pwdata[0];
      inv_smp_q <= apb_write && apb_hit_invalidate && s_apb_pwdata[1];
      inv_texel_q <= apb_write && apb_hit_invalidate && s_apb_pwdata[2];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      param_q[0] <= PARAM0_RESET;
      param_q[1] <= PARAM1_RESET;
      param_q[2] <= PARAM_NEUTRAL_RESET;
      param_q[3] <= PARAM_NEUTRAL_RESET;
    end else begin
      if (apb_write && apb_hit_param[0]) begin
        param_q[0] <= param_written;
      end
      if (apb_write && apb_hit_param[1]) begin
        param_q[1] <= param_written;
      end
      if (apb_write && apb_hit_param[2]) begin
        param_q[2] <= param_written;
      end
      if (apb_write && apb_hit_param[3]) begin
        param_q[3] <= param_written;
      end
    end
  end

  // read mux
  reg [CPT_APB_DATA_W-1:0] apb_read_value;

  always @(*) begin
    apb_read_value = {CPT_APB_DATA_W{1'b0}};
    if (apb_hit_id) begin
      apb_read_value = ID_VALUE;
    end
    if (apb_hit_tex_base) begin
      apb_read_value = tex_base_q;
    end
    if (apb_hit_smp_base) begin
      apb_read_value = smp_base_q;
    end
    if (apb_hit_status) begin
      apb_read_value[STATUS_BUSY_BIT-1:0] = slots_used;
      apb_read_value[STATUS_BUSY_BIT] = (slots_used != {CPT_SLOT_COUNT_W{1'b0}});
    end
    if (apb_hit_error) begin
      apb_read_value[ERROR_W-1:0] = error_q;
    end
    if (apb_hit_param[0]) begin
      apb_read_value = param_q[0];
    end
    if (apb_hit_param[1]) begin
      apb_read_value = param_q[1];
    end
    if (apb_hit_param[2]) begin
      apb_read_value = param_q[2];
    end
    if (apb_hit_param[3]) begin
      apb_read_value = param_q[3];
    end
  end

  // Read data and the error flag are sampled in every selected cycle, so the
  // access phase presents values taken at the edge that ended the setup phase.
  reg [CPT_APB_DATA_W-1:0] apb_rdata_q;
  reg apb_slverr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q  <= 1'b0;
      apb_rdata_q  <= {CPT_APB_DATA_W{1'b0}};
      apb_slverr_q <= 1'b0;
    end else begin
      apb_ready_q <= 1'b1;
      apb_rdata_q  <= (s_apb_psel && !s_apb_pwrite && !apb_refused) ? apb_read_value : {CPT_APB_DATA_W{1'b0}};
      apb_slverr_q <= s_apb_psel && apb_refused;
    end
  end

  assign s_apb_prdata = apb_rdata_q;
  assign s_apb_pready = apb_ready_q;
  assign s_apb_pslverr = apb_slverr_q;

  assign reg_tex_base = tex_base_q;
  assign reg_smp_base = smp_base_q;
  assign reg_param = {param_q[3], param_q[2], param_q[1], param_q[0]};
  assign inv_tex = inv_tex_q;
  assign inv_smp = inv_smp_q;
  assign inv_texel = inv_texel_q;

endmodule
