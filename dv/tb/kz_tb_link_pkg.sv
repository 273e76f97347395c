// Network tests of the build with link layers

package kz_tb_link_pkg;

  import kz_tb_pkg::*;

  `include "kz_tb_tests_link.svh"

endpackage
