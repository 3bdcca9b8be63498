// Hit counts of the test plan's cover points, printed once at the end of a run
package tb_cover_pkg;

  int unsigned hits[string];
  bit printed;

  function automatic void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  // The coverage report sums these lines over every test log
  function automatic void print();
    if (printed) return;
    printed = 1'b1;
    foreach (hits[name]) $display("COVER %s %0d", name, hits[name]);
  endfunction

endpackage
