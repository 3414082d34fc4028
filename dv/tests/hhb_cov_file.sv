module hhb_cov_file;

  string test;
  string path;

  // The unit scripts pass no coverage plusarg, so the file is named here from +test. The old
  // file is removed first, so a run that ends without writing leaves none behind.
  initial begin
    if ($value$plusargs("test=%s", test)) begin
      path = {`HHB_COV_DIR, "/", test, ".dat"};
      $c("std::remove(", path, ".c_str());");
      $c("Verilated::threadContextp()->coverageFilename(", path, ");");
    end
  end

endmodule

bind `HHB_COV_TOP hhb_cov_file cov_file ();
