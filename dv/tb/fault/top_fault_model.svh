  // values of a decapsulation that no output may carry, from the image staged with
  // dpk_model_put_image: 0 K', 1 K' xor K_bar, 2 m', 3 theta', 4 seed_dk, 5 sigma, 6 seed_KEM
  // and 7 K_bar; the run returns 0 once they are made
  import "DPI-C" function int dpk_model_decaps_run(
    input longint unsigned desc[16],
    input longint unsigned param[16]
  );

  import "DPI-C" function int unsigned dpk_model_decaps_bytes(input int unsigned value);

  import "DPI-C" function longint unsigned dpk_model_decaps_word(
    input int unsigned value,
    input int unsigned index
  );

  import "DPI-C" function int unsigned dpk_model_decaps_match();
