// idn_nand_page: the bytes of one programmed page of one plane (spare area included).
// Pages that were never programmed, or were erased, are not stored: they read as all FFh.
class idn_nand_page;
  byte unsigned b[];

  function new(int unsigned size);
    b = new[size];
    foreach (b[i]) b[i] = 8'hFF;
  endfunction
endclass
