  `include "tb_upset_requests.svh"

  // the link state and the agreement of the copies are read from inner registers
  assign link_state = 'x;
  assign copies_agree = '0;
