// Tag fault requests

interface kl_fault_if;
  int   bank;
  int   row;
  int   pos;
  int   flipped;
  int   entry_w;
  int   tag_w;
  int   banks;
  event flip;
endinterface
