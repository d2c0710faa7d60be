module tb_ecg_ref;

  import pcp_tb_pkg::*;

  initial begin
    string outdir;
    int rc;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/ecg/selftest";
    $fflush();
    rc = $system({"python3 dv/ecg/ref_selftest.py ", outdir});
    check(rc == 0, $sformatf("ECG reference self-test (exit %0d)", rc));
    finish(1);
  end

endmodule
