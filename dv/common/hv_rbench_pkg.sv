// ============================================================================
// hv_rbench_pkg.sv : stimulus helpers of the reconstruction testbenches
// ============================================================================

package hv_rbench_pkg;

  typedef int values_t [384];
  typedef int modes_t [16];
  typedef int list4_t [6][16];
  typedef int list8_t [2][64];

  // ==========================================================================
  // Model dump files
  // ==========================================================================

  function automatic int mb_key(int pic, int addr);
    return pic * 65536 + addr;
  endfunction

  function automatic void split(input string line, ref string tokens [$]);
    string token;
    tokens.delete();
    token = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\n" || line[i] == "\t") begin
        if (token.len() != 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(line[i])};
      end
    end
    if (token.len() != 0) tokens.push_back(token);
  endfunction

  // Class code of an MBC_ name as in hv_pkg::mb_class_e, -1 if unknown
  function automatic int class_of(string name);
    case (name)
      "MBC_I4X4":    return 0;
      "MBC_I8X8":    return 1;
      "MBC_I16X16":  return 2;
      "MBC_IPCM":    return 3;
      "MBC_P":       return 4;
      "MBC_P_SKIP":  return 5;
      "MBC_B":       return 6;
      "MBC_B_SKIP":  return 7;
      "MBC_CONCEAL": return 8;
      default:       return -1;
    endcase
  endfunction

  // Residual (RES) and reconstructed (REC) samples per macroblock key
  function automatic bit read_px(input string prefix, ref values_t res_of [int],
                                 ref values_t rec_of [int]);
    int    fd;
    string line;
    string tokens [$];
    fd = $fopen({prefix, ".px.txt"}, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(line, fd) != 0) begin
      split(line, tokens);
      if (tokens.size() == 387 && (tokens[0] == "RES" || tokens[0] == "REC")) begin
        values_t values;
        for (int i = 0; i < 384; i++) values[i] = tokens[3+i].atoi();
        if (tokens[0] == "RES") res_of[mb_key(tokens[1].atoi(), tokens[2].atoi())] = values;
        else rec_of[mb_key(tokens[1].atoi(), tokens[2].atoi())] = values;
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Coefficients as the entropy decoders write them, zero where none is given
  function automatic bit read_coefs(input string prefix, ref values_t coef_of [int]);
    int    fd;
    int    pic;
    string line;
    string tokens [$];
    pic = 0;
    fd = $fopen({prefix, ".se.txt"}, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(line, fd) != 0) begin
      int first;
      split(line, tokens);
      first = -1;
      if (tokens.size() > 4 && tokens[0] == "SLICE") pic = tokens[1].atoi();
      if (tokens.size() > 9 && tokens[0] == "SE" && tokens[2] == "SE_RESIDUAL") first = 10;
      if (tokens.size() > 9 && tokens[0] == "CV") first = 10;
      if (first > 0) begin
        int key = mb_key(pic, tokens[1].atoi());
        if (!coef_of.exists(key)) begin
          values_t zero;
          foreach (zero[i]) zero[i] = 0;
          coef_of[key] = zero;
        end
        for (int t = first; t + 1 < tokens.size(); t += 2) begin
          coef_of[key][tokens[t].atoi()] = tokens[t+1].atoi();
        end
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Scaling lists per picture and slice (key picture * 256 + slice), flat
  // where a slice gives none
  function automatic bit read_lists(input string prefix, ref list4_t list4_of [int],
                                    ref list8_t list8_of [int]);
    int    fd;
    string line;
    string tokens [$];
    fd = $fopen({prefix, ".slice.txt"}, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(line, fd) != 0) begin
      split(line, tokens);
      if (tokens.size() == 20 && tokens[0] == "SCALE4") begin
        int key = tokens[1].atoi() * 256 + tokens[2].atoi();
        if (!list4_of.exists(key)) begin
          list4_t flat;
          foreach (flat[i, j]) flat[i][j] = 16;
          list4_of[key] = flat;
        end
        for (int i = 0; i < 16; i++) list4_of[key][tokens[3].atoi()][i] = tokens[4+i].atoi();
      end
      if (tokens.size() == 68 && tokens[0] == "SCALE8") begin
        int key = tokens[1].atoi() * 256 + tokens[2].atoi();
        if (!list8_of.exists(key)) begin
          list8_t flat;
          foreach (flat[i, j]) flat[i][j] = 16;
          list8_of[key] = flat;
        end
        for (int i = 0; i < 64; i++) list8_of[key][tokens[3].atoi()][i] = tokens[4+i].atoi();
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // ==========================================================================
  // Random intra modes
  // ==========================================================================

  // A 4x4 or 8x8 mode among those whose samples are available
  function automatic int pick_block_mode(bit top, bit left, bit corner);
    int options [$];
    options.push_back(2);
    if (top) begin
      options.push_back(0);
      options.push_back(3);
      options.push_back(7);
    end
    if (left) begin
      options.push_back(1);
      options.push_back(8);
    end
    if (top && left && corner) begin
      options.push_back(4);
      options.push_back(5);
      options.push_back(6);
    end
    return options[$urandom_range(options.size() - 1)];
  endfunction

  function automatic int pick_whole_mode(bit top, bit left, bit corner, bit chroma);
    int options [$];
    options.push_back(chroma ? 0 : 2);
    if (top) options.push_back(chroma ? 2 : 0);
    if (left) options.push_back(1);
    if (top && left && corner) options.push_back(3);
    return options[$urandom_range(options.size() - 1)];
  endfunction

endpackage
