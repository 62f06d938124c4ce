  // the valid twin of a ciphertext, the buffers given one word at a time: ek is buffer 0, dk
  // (share 0 xor share 1) buffer 1 and the ciphertext buffer 2
  import "DPI-C" function void dpk_model_twin_word(
    input int unsigned     buffer,
    input int unsigned     index,
    input longint unsigned word
  );

  // m' and the twin of the ciphertext given, 0 once both are made
  import "DPI-C" function int dpk_model_twin_run(input longint unsigned param[16]);

  // the twin's ciphertext buffer by word, m' by byte and the twin's K by word
  import "DPI-C" function longint unsigned dpk_model_twin_ct(input int unsigned index);
  import "DPI-C" function byte unsigned dpk_model_twin_message(input int unsigned index);
  import "DPI-C" function longint unsigned dpk_model_twin_key(input int unsigned index);
