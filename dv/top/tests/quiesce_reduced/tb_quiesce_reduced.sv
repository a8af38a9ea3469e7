// Quiesce and reset rounds of cw_toe at reduced size

// The file list defines CW_SIZE_REDUCED, so these runs see 8 connections, 4 sessions and 32 task
// entries whatever SIZE make test is given
module tb_quiesce_reduced;
  tb_quiesce quiesce ();
endmodule
