// SECDED constants

// Poisoned data words store their check bits XORed with this mask. Every
// check value is the valid code of some data word, so no fixed check value
// can fail for all data. Inverting all eight bits keeps the overall parity
// and leaves a Hamming syndrome of 7'h7f, which always decodes as a double
// error.
localparam [7:0] SECDED_POISON_CHECK_64 = 8'hff;
