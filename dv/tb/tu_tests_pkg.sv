/* verilator lint_off DECLFILENAME */
/* verilator lint_off SYMRSVDWORD */  // a test local may be a C++ word, which gets renamed
package tu_tests_pkg;
  import tu_pkg::*;
  import tu_tb_pkg::*;

  // Each test is a method of this class, so Verilator compiles it as a C++ function
  // of its own. Inlined into the initial block of the top, all of them made one
  // function of about 95,000 lines, by far the longest compile of the build.
  class tu_tests;
    `include "tests.svh"
  endclass

endpackage
