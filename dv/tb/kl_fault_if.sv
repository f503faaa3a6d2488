// Tag fault requests

interface kl_fault_if;
  int   bank;
  int   row;
  int   pos;
  int   flipped;
  int   entry_w;
  int   tag_w;
  int   banks;
  bit   stuck;
  bit   stuck_value;

  // Requests count up, because events do not pass a virtual interface in
  // every simulator
  int   flip_req;
  int   stick_req;
endinterface
