// Forms the report of a walked block and folds its outcome into the job summary.
module wz_out_blk
  import wz_pkg::*;
  import wz_out_pkg::*;
(
    input  logic           [SLOT_W-1:0] slot_i,
    // verilator lint_off UNUSEDSIGNAL
    // A block result carries more than the report needs.
    input  wz_eng_result_t              res_i,
    // verilator lint_on UNUSEDSIGNAL
    input  wz_harq_flags_t              harq_i,
    input  logic                        crc_none_i,
    input  addr_t                       rpt_addr_i,
    input  logic           [  CB_W-1:0] blk_i,
    input  logic                        last_i,      // last block of the job
    input  out_summary_t                acc_i,
    output logic                        pass_o,
    output out_rpt_t                    rpt_o,
    output out_summary_t                acc_o
);

  logic [BLK_FLAGS_W-1:0] flags;

  assign pass_o = res_i.crc_ok || (crc_none_i && res_i.syn_ok && !res_i.no_data);

  // BLOCK REPORT
  always_comb begin
    flags                     = '0;
    flags[BF_DTX]             = res_i.info.flags[BF_DTX];
    flags[BF_ABORTED]         = res_i.info.flags[BF_ABORTED];
    flags[BF_PRIOR_ABSENT]    = harq_i.prior_absent;
    flags[BF_HARQ_INTEGRITY]  = harq_i.integrity;
    flags[BF_HARQ_WR_ERR]     = harq_i.wr_err;
    flags[BF_NO_DATA]         = res_i.no_data;
    flags[BF_TRUNCATED]       = res_i.info.flags[BF_TRUNCATED];
    flags[BF_NOT_DECODED]     = !res_i.decoded;

    rpt_o                     = '0;
    rpt_o.slot                = slot_i;
    rpt_o.addr                = rpt_addr_i;
    rpt_o.last                = last_i;
    rpt_o.data[5:0]           = res_i.iterations;
    rpt_o.data[6]             = res_i.syn_ok;
    rpt_o.data[7]             = res_i.crc_ok;
    rpt_o.data[15:8]          = flags;
    rpt_o.data[23:16]         = blk_i;
    rpt_o.data[32+:SAT_CNT_W] = res_i.info.sat_cnt;
    rpt_o.data[64+:MAG_SUM_W] = res_i.info.mag_sum;
    rpt_o.data[96+:E_W]       = res_i.info.e;
  end

  // JOB SUMMARY
  always_comb begin
    acc_o              = acc_i;
    acc_o.all_pass     = acc_i.all_pass && pass_o;
    acc_o.dtx          = acc_i.dtx || flags[BF_DTX];
    acc_o.prior_absent = acc_i.prior_absent || harq_i.prior_absent;
    acc_o.integrity    = acc_i.integrity || harq_i.integrity;
    acc_o.wr_err       = acc_i.wr_err || harq_i.wr_err;
    acc_o.no_data      = acc_i.no_data || res_i.no_data;
    acc_o.undecoded    = acc_i.undecoded || !res_i.decoded;
    if (res_i.iterations > acc_i.max_iter) acc_o.max_iter = res_i.iterations;
    if (!pass_o) acc_o.fail_count = acc_i.fail_count + 1'b1;
  end

endmodule
