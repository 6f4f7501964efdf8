// Coverage data of a bench that ends in $fatal

// A bench that ends in $fatal exits before the simulator writes its coverage.
// The exit callback writes it instead, so that a bench whose only failure is a
// listed known issue still counts. The bench's exit status is unchanged.
module kpd_ldpc_cov_exit;
  initial $c("Verilated::addExitCb([](void*) { VerilatedCov::write(); }, nullptr);");
endmodule

bind tb_kpd_ldpc_harq kpd_ldpc_cov_exit u_kpd_ldpc_cov_exit ();
