// Stash port bursts and line operations as the model sees them

typedef class kl_dev_txn;

// One line operation of a burst
class kl_dev_op;
  kl_dev_txn txn;
  int index;
  longint line;
  bit write;
  bit hint;
  bit [511:0] data;
  bit [63:0] strb;

  // Progress at the home slice
  bit admitted;
  int slice;
  int trk;
  longint adm_cyc;
  bit applied;
  bit performed;
  longint perform_cyc;
  bit wait_write;
  bit mem_error;

  // A partial write found an uncorrectable word in a clean line and must
  // be looked up again as a miss
  bit refetch_due;
  int refetches;

  // Read result: the value and which beats answer SLVERR
  bit known;
  bit [511:0] value;
  bit [1:0] beat_err;
  int beats_returned;

  // Halves already returned at the port, with their data and RRESP
  bit [1:0] returned;
  bit [255:0] returned_data[2];
  int returned_resp[2];

  function bit full();
    return strb == '1;
  endfunction

  function string describe();
    return $sformatf("%s op %0d of ID %0d line %h", write ? "write" : "read", index, txn_id(), line);
  endfunction

  function int txn_id();
    return (txn == null) ? -1 : txn.id;
  endfunction
endclass

// One accepted burst
class kl_dev_txn;
  bit write;
  int id;
  longint addr;
  int len;
  int kind;
  int size;
  bit hint;
  bit legal;
  longint accept_cyc;
  longint serial;
  kl_dev_op ops[$];

  // Line operation and half of every beat
  int beat_op[$];
  int beat_half[$];
  int next_beat;

  function bit all_performed();
    foreach (ops[i]) if (!ops[i].performed) return 0;
    return 1;
  endfunction

  function string describe();
    return $sformatf(
        "%s ID %0d addr %h len %0d burst %0d size %0d hint %0d",
        write ? "write" : "read",
        id,
        addr,
        len,
        kind,
        size,
        hint
    );
  endfunction
endclass
