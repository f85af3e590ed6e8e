// cells_secded_pkg: reference model of the SECDED cells' unit test.
// Function: the code's parity-check matrix, encoder and decoder (cells_secded_model).
package cells_secded_pkg;
  `include "cells_secded_model.svh"
endpackage
