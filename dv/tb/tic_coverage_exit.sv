// Coverage data of a run that ends on $fatal.
module tic_coverage_exit;

  // The generated main() writes the data only after $finish, and $fatal exits from inside the
  // model, so a failing run, a known issue included, would leave no data. The exit callback
  // writes it to the file of +verilator+coverage+file before that exit.
  initial
    $c(
        "Verilated::addExitCb([](void*) { Verilated::threadContextp()->coveragep()->write(); }, ",
        "nullptr);"
    );

endmodule

bind tic_tb tic_coverage_exit u_coverage_exit ();
