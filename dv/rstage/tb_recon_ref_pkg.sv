// ============================================================================
// tb_recon_ref_pkg.sv : reference model of scaling, transforms and intra
// ============================================================================

package tb_recon_ref_pkg;

  // Macroblock classes as in hv_pkg::mb_class_e
  localparam int CLS_I4X4    = 0;
  localparam int CLS_I8X8    = 1;
  localparam int CLS_I16X16  = 2;
  localparam int CLS_IPCM    = 3;
  localparam int CLS_CONCEAL = 8;

  // ==========================================================================
  // Scaling (H.264 Recommendation, clauses 8.5.6 to 8.5.13)
  // ==========================================================================

  function automatic int norm_adjust4(int m, int i, int j);
    int v [6][3] = '{'{10, 16, 13}, '{11, 18, 14}, '{13, 20, 16},
                     '{14, 23, 18}, '{16, 25, 20}, '{18, 29, 23}};
    if (i % 2 == 0 && j % 2 == 0) return v[m][0];
    if (i % 2 == 1 && j % 2 == 1) return v[m][1];
    return v[m][2];
  endfunction

  function automatic int norm_adjust8(int m, int i, int j);
    int v [6][6] = '{'{20, 18, 32, 19, 25, 24}, '{22, 19, 35, 21, 28, 26},
                     '{26, 23, 42, 24, 33, 31}, '{28, 25, 45, 26, 35, 33},
                     '{32, 28, 51, 30, 40, 38}, '{36, 32, 58, 34, 46, 43}};
    if (i % 4 == 0 && j % 4 == 0) return v[m][0];
    if (i % 2 == 1 && j % 2 == 1) return v[m][1];
    if (i % 4 == 2 && j % 4 == 2) return v[m][2];
    if ((i % 4 == 0 && j % 2 == 1) || (i % 2 == 1 && j % 4 == 0)) return v[m][3];
    if ((i % 4 == 0 && j % 4 == 2) || (i % 4 == 2 && j % 4 == 0)) return v[m][4];
    return v[m][5];
  endfunction

  // Arithmetic shift that rounds toward minus infinity, as >> on signed values
  function automatic longint asr(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic void note_range(longint value, ref bit overflow);
    if (value < -32768 || value > 32767) overflow = 1'b1;
  endfunction

  // 4x4 block inverse transform of clause 8.5.12.2
  function automatic void idct4(input longint d [4][4], output longint r [4][4], ref bit overflow);
    longint f [4][4];
    longint h [4][4];
    for (int i = 0; i < 4; i++) begin
      longint e0 = d[i][0] + d[i][2];
      longint e1 = d[i][0] - d[i][2];
      longint e2 = asr(d[i][1], 1) - d[i][3];
      longint e3 = d[i][1] + asr(d[i][3], 1);
      f[i][0] = e0 + e3;
      f[i][1] = e1 + e2;
      f[i][2] = e1 - e2;
      f[i][3] = e0 - e3;
      for (int j = 0; j < 4; j++) note_range(f[i][j], overflow);
    end
    for (int j = 0; j < 4; j++) begin
      longint g0 = f[0][j] + f[2][j];
      longint g1 = f[0][j] - f[2][j];
      longint g2 = asr(f[1][j], 1) - f[3][j];
      longint g3 = f[1][j] + asr(f[3][j], 1);
      h[0][j] = g0 + g3;
      h[1][j] = g1 + g2;
      h[2][j] = g1 - g2;
      h[3][j] = g0 - g3;
    end
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        note_range(h[i][j], overflow);
        r[i][j] = asr(h[i][j] + 32, 6);
      end
    end
  endfunction

  // One dimension of the 8x8 transform of clause 8.5.13.2
  function automatic void idct8_line(input longint d [8], output longint o [8]);
    longint e [8];
    longint f [8];
    e[0] = d[0] + d[4];
    e[1] = -d[3] + d[5] - d[7] - asr(d[7], 1);
    e[2] = d[0] - d[4];
    e[3] = d[1] + d[7] - d[3] - asr(d[3], 1);
    e[4] = asr(d[2], 1) - d[6];
    e[5] = -d[1] + d[7] + d[5] + asr(d[5], 1);
    e[6] = d[2] + asr(d[6], 1);
    e[7] = d[3] + d[5] + d[1] + asr(d[1], 1);
    f[0] = e[0] + e[6];
    f[1] = e[1] + asr(e[7], 2);
    f[2] = e[2] + e[4];
    f[3] = e[3] + asr(e[5], 2);
    f[4] = e[2] - e[4];
    f[5] = asr(e[3], 2) - e[5];
    f[6] = e[0] - e[6];
    f[7] = e[7] - asr(e[1], 2);
    o[0] = f[0] + f[7];
    o[1] = f[2] + f[5];
    o[2] = f[4] + f[3];
    o[3] = f[6] + f[1];
    o[4] = f[6] - f[1];
    o[5] = f[4] - f[3];
    o[6] = f[2] - f[5];
    o[7] = f[0] - f[7];
  endfunction

  function automatic void idct8(input longint d [8][8], output longint r [8][8], ref bit overflow);
    longint g [8][8];
    longint line_in [8];
    longint line_out [8];
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 8; j++) line_in[j] = d[i][j];
      idct8_line(line_in, line_out);
      for (int j = 0; j < 8; j++) begin
        g[i][j] = line_out[j];
        note_range(g[i][j], overflow);
      end
    end
    for (int j = 0; j < 8; j++) begin
      for (int i = 0; i < 8; i++) line_in[i] = g[i][j];
      idct8_line(line_in, line_out);
      for (int i = 0; i < 8; i++) begin
        note_range(line_out[i], overflow);
        r[i][j] = asr(line_out[i] + 32, 6);
      end
    end
  endfunction

  function automatic longint dequant4(longint c, int ls, int qp);
    if (qp >= 24) return c * ls <<< (qp / 6 - 4);
    return asr(c * ls + (64'sd1 <<< (3 - qp / 6)), 4 - qp / 6);
  endfunction

  function automatic longint dequant8(longint c, int ls, int qp);
    if (qp >= 36) return c * ls <<< (qp / 6 - 6);
    return asr(c * ls + (64'sd1 <<< (5 - qp / 6)), 6 - qp / 6);
  endfunction

  // luma4x4BlkIdx of the 4x4 block at block column bx and block row by
  function automatic int blk_index(int bx, int by);
    return 8 * (by / 2) + 4 * (bx / 2) + 2 * (by % 2) + (bx % 2);
  endfunction

  // Residual of one macroblock in pixel order (luma 16x16, Cb 8x8, Cr 8x8)
  // from coefficients in the coefficient buffer layout. Sets overflow when
  // a value leaves the 16-bit range that conforming streams keep to.
  function automatic void residual_mb(input int coef [384], input int mbc, input bit t8x8,
                                      input int qp [3], input int list4 [6][16],
                                      input int list8 [2][64], output int res [384],
                                      output bit overflow);
    bit     intra;
    longint d4 [4][4];
    longint r4 [4][4];
    longint d8 [8][8];
    longint r8 [8][8];
    longint dc_luma [4][4];
    overflow = 1'b0;
    intra    = (mbc <= CLS_IPCM);
    foreach (res[i]) res[i] = 0;

    if (mbc == CLS_IPCM) begin
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          res[16*y+x] = coef[16*blk_index(x/4, y/4) + 4*(y%4) + x%4];
        end
      end
      for (int p = 0; p < 2; p++) begin
        for (int y = 0; y < 8; y++) begin
          for (int x = 0; x < 8; x++) begin
            res[256+64*p+8*y+x] = coef[256+64*p+16*(2*(y/4)+x/4)+4*(y%4)+x%4];
          end
        end
      end
      return;
    end

    // Luma
    if (mbc == CLS_I16X16) begin
      longint c [4][4];
      longint t [4][4];
      longint f [4][4];
      int     h [4][4] = '{'{1, 1, 1, 1}, '{1, 1, -1, -1}, '{1, -1, -1, 1}, '{1, -1, 1, -1}};
      int     ls = list4[0][0] * norm_adjust4(qp[0] % 6, 0, 0);
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) c[i][j] = coef[16*blk_index(j, i)];
      end
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) begin
          t[i][j] = 0;
          for (int k = 0; k < 4; k++) t[i][j] += c[i][k] * h[k][j];
        end
      end
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) begin
          f[i][j] = 0;
          for (int k = 0; k < 4; k++) f[i][j] += h[i][k] * t[k][j];
          note_range(f[i][j], overflow);
          if (qp[0] >= 36) dc_luma[i][j] = f[i][j] * ls <<< (qp[0] / 6 - 6);
          else dc_luma[i][j] = asr(f[i][j] * ls + (64'sd1 <<< (5 - qp[0] / 6)), 6 - qp[0] / 6);
          note_range(dc_luma[i][j], overflow);
        end
      end
    end

    if (t8x8 && mbc != CLS_I16X16) begin
      for (int k = 0; k < 4; k++) begin
        int list = intra ? 0 : 1;
        for (int i = 0; i < 8; i++) begin
          for (int j = 0; j < 8; j++) begin
            int ls = list8[list][8*i+j] * norm_adjust8(qp[0] % 6, i, j);
            d8[i][j] = dequant8(coef[64*k+8*i+j], ls, qp[0]);
            note_range(d8[i][j], overflow);
          end
        end
        idct8(d8, r8, overflow);
        for (int i = 0; i < 8; i++) begin
          for (int j = 0; j < 8; j++) res[16*(8*(k/2)+i) + 8*(k%2)+j] = int'(r8[i][j]);
        end
      end
    end else begin
      for (int by = 0; by < 4; by++) begin
        for (int bx = 0; bx < 4; bx++) begin
          int b    = blk_index(bx, by);
          int list = intra ? 0 : 3;
          for (int i = 0; i < 4; i++) begin
            for (int j = 0; j < 4; j++) begin
              int ls = list4[list][4*i+j] * norm_adjust4(qp[0] % 6, i, j);
              d4[i][j] = dequant4(coef[16*b+4*i+j], ls, qp[0]);
              note_range(d4[i][j], overflow);
            end
          end
          if (mbc == CLS_I16X16) d4[0][0] = dc_luma[by][bx];
          idct4(d4, r4, overflow);
          for (int i = 0; i < 4; i++) begin
            for (int j = 0; j < 4; j++) res[16*(4*by+i) + 4*bx+j] = int'(r4[i][j]);
          end
        end
      end
    end

    // Chroma, DC first
    for (int p = 0; p < 2; p++) begin
      longint c [4];
      longint f [4];
      longint dc [4];
      int     list = intra ? 1 + p : 4 + p;
      int     q    = qp[1+p];
      int     ls   = list4[list][0] * norm_adjust4(q % 6, 0, 0);
      for (int b = 0; b < 4; b++) c[b] = coef[256+64*p+16*b];
      f[0] = c[0] + c[1] + c[2] + c[3];
      f[1] = c[0] - c[1] + c[2] - c[3];
      f[2] = c[0] + c[1] - c[2] - c[3];
      f[3] = c[0] - c[1] - c[2] + c[3];
      for (int b = 0; b < 4; b++) begin
        note_range(f[b], overflow);
        dc[b] = asr((f[b] * ls) <<< (q / 6), 5);
        note_range(dc[b], overflow);
      end
      for (int b = 0; b < 4; b++) begin
        for (int i = 0; i < 4; i++) begin
          for (int j = 0; j < 4; j++) begin
            int ls_ac = list4[list][4*i+j] * norm_adjust4(q % 6, i, j);
            d4[i][j] = dequant4(coef[256+64*p+16*b+4*i+j], ls_ac, q);
            note_range(d4[i][j], overflow);
          end
        end
        d4[0][0] = dc[b];
        idct4(d4, r4, overflow);
        for (int i = 0; i < 4; i++) begin
          for (int j = 0; j < 4; j++) begin
            res[256+64*p+8*(4*(b/2)+i)+4*(b%2)+j] = int'(r4[i][j]);
          end
        end
      end
    end
  endfunction

  // ==========================================================================
  // Intra prediction (clause 8.3) on a canvas: luma canvas[y+1][x+1] for
  // y -1..15 and x -1..23, chroma canvas[p][y+1][x+1] for y, x -1..7. Row 0
  // and column 0 hold the neighbours, the rest fills during reconstruction.
  // ==========================================================================

  typedef struct {
    int  mbc;
    int  modes [16];
    int  i16_mode;
    int  chroma_mode;
    bit  avail_a;
    bit  avail_b;
    bit  avail_c;
    bit  avail_d;
    bit  conceal_fill;
  } intra_mb_t;

  function automatic int clip1(int value);
    return (value < 0) ? 0 : (value > 255) ? 255 : value;
  endfunction

  // Availability of luma sample (x, y) relative to the macroblock while the
  // block of size n at (bx0, by0) is predicted, per clause 6.4.11.4
  function automatic bit luma_avail(intra_mb_t mb, int x, int y, int bx0, int by0, int n);
    if (x < 0 && y < 0) return mb.avail_d;
    if (x < 0 && y < 16) return mb.avail_a;
    if (x < 16 && y < 0) return mb.avail_b;
    if (y < 0) return mb.avail_c;
    if (x >= 16) return 1'b0;
    if (n == 4) return blk_index(x / 4, y / 4) < blk_index(bx0 / 4, by0 / 4);
    return (2 * (y / 8) + x / 8) < (2 * (by0 / 8) + bx0 / 8);
  endfunction

  function automatic int avg3(int a, int b, int c);
    return (a + 2 * b + c + 2) >> 2;
  endfunction

  function automatic int avg2(int a, int b);
    return (a + b + 1) >> 1;
  endfunction

  // Intra NxN prediction of one block from its reference samples, indices
  // shifted by one so that p[x+1][y+1] holds p[x, y] for x or y equal to -1.
  function automatic void predict_nxn(int n, int mode, int p [17][17], bit top_ok, bit left_ok,
                                      output int pred [8][8]);
    for (int y = 0; y < n; y++) begin
      for (int x = 0; x < n; x++) begin
        int v;
        case (mode)
          0: v = p[x+1][0];
          1: v = p[0][y+1];
          2: begin
            int st = 0;
            int sl = 0;
            for (int i = 0; i < n; i++) begin
              st += p[i+1][0];
              sl += p[0][i+1];
            end
            if (top_ok && left_ok) v = (st + sl + n) >> ((n == 4) ? 3 : 4);
            else if (left_ok) v = (sl + n / 2) >> ((n == 4) ? 2 : 3);
            else if (top_ok) v = (st + n / 2) >> ((n == 4) ? 2 : 3);
            else v = 128;
          end
          3: begin
            if (x == n - 1 && y == n - 1) v = (p[2*n-1][0] + 3 * p[2*n][0] + 2) >> 2;
            else v = avg3(p[x+y+1][0], p[x+y+2][0], p[x+y+3][0]);
          end
          4: begin
            if (x > y) v = avg3(p[x-y-1][0], p[x-y][0], p[x-y+1][0]);
            else if (x < y) v = avg3(p[0][y-x-1], p[0][y-x], p[0][y-x+1]);
            else v = avg3(p[1][0], p[0][0], p[0][1]);
          end
          5: begin
            int z = 2 * x - y;
            if (z >= 0 && z % 2 == 0) v = avg2(p[x-(y>>1)][0], p[x-(y>>1)+1][0]);
            else if (z > 0) v = avg3(p[x-(y>>1)-1][0], p[x-(y>>1)][0], p[x-(y>>1)+1][0]);
            else if (z == -1) v = avg3(p[0][1], p[0][0], p[1][0]);
            else v = avg3(p[0][y-2*x], p[0][y-2*x-1], p[0][y-2*x-2]);
          end
          6: begin
            int z = 2 * y - x;
            if (z >= 0 && z % 2 == 0) v = avg2(p[0][y-(x>>1)], p[0][y-(x>>1)+1]);
            else if (z > 0) v = avg3(p[0][y-(x>>1)-1], p[0][y-(x>>1)], p[0][y-(x>>1)+1]);
            else if (z == -1) v = avg3(p[0][1], p[0][0], p[1][0]);
            else v = avg3(p[x-2*y][0], p[x-2*y-1][0], p[x-2*y-2][0]);
          end
          7: begin
            if (y % 2 == 0) v = avg2(p[x+(y>>1)+1][0], p[x+(y>>1)+2][0]);
            else v = avg3(p[x+(y>>1)+1][0], p[x+(y>>1)+2][0], p[x+(y>>1)+3][0]);
          end
          default: begin
            int z = x + 2 * y;
            if (z < 2 * n - 3 && z % 2 == 0) v = avg2(p[0][y+(x>>1)+1], p[0][y+(x>>1)+2]);
            else if (z < 2 * n - 3) v = avg3(p[0][y+(x>>1)+1], p[0][y+(x>>1)+2], p[0][y+(x>>1)+3]);
            else if (z == 2 * n - 3) v = (p[0][n-1] + 3 * p[0][n] + 2) >> 2;
            else v = p[0][n];
          end
        endcase
        pred[y][x] = v;
      end
    end
  endfunction

  // Reconstruction of one macroblock; recon and pred are in pixel order
  function automatic void intra_mb(input intra_mb_t mb, input int canvas_y [17][25],
                                   input int canvas_c [2][9][9], input int res [384],
                                   output int recon [384]);
    int cy [17][25];
    int cc [2][9][9];
    cy = canvas_y;
    cc = canvas_c;

    if (mb.mbc == CLS_I4X4 || mb.mbc == CLS_I8X8) begin
      int n     = (mb.mbc == CLS_I4X4) ? 4 : 8;
      int count = (n == 4) ? 16 : 4;
      for (int blk = 0; blk < count; blk++) begin
        int     bx0;
        int     by0;
        int     p [17][17];
        bit     ok [17][17];
        int     pred [8][8];
        int     mode;
        if (n == 4) begin
          bx0  = 4 * (2 * ((blk / 4) % 2) + blk % 2);
          by0  = 4 * (2 * (blk / 8) + (blk / 2) % 2);
          mode = mb.modes[blk];
        end else begin
          bx0  = 8 * (blk % 2);
          by0  = 8 * (blk / 2);
          mode = mb.modes[4*blk];
        end
        for (int i = -1; i < 2 * n; i++) begin
          p[i+1][0]  = cy[by0][bx0+i+1];
          ok[i+1][0] = luma_avail(mb, bx0 + i, by0 - 1, bx0, by0, n);
        end
        for (int j = 0; j < n; j++) begin
          p[0][j+1]  = cy[by0+j+1][bx0];
          ok[0][j+1] = luma_avail(mb, bx0 - 1, by0 + j, bx0, by0, n);
        end
        // Substitute the missing above-right samples
        if (!ok[n+1][0] && ok[n][0]) begin
          for (int i = n; i < 2 * n; i++) begin
            p[i+1][0]  = p[n][0];
            ok[i+1][0] = 1'b1;
          end
        end
        // Reference sample filtering of clause 8.3.2.2.1
        if (n == 8) begin
          int q [17][17];
          q = p;
          if (ok[1][0]) begin
            q[1][0] = ok[0][0] ? avg3(p[0][0], p[1][0], p[2][0]) : (3 * p[1][0] + p[2][0] + 2) >> 2;
            for (int x = 1; x < 15; x++) q[x+1][0] = avg3(p[x][0], p[x+1][0], p[x+2][0]);
            q[16][0] = (p[15][0] + 3 * p[16][0] + 2) >> 2;
          end
          if (ok[0][0]) begin
            if (!ok[1][0] || !ok[0][1]) begin
              if (ok[1][0]) q[0][0] = (3 * p[0][0] + p[1][0] + 2) >> 2;
              else if (ok[0][1]) q[0][0] = (3 * p[0][0] + p[0][1] + 2) >> 2;
              else q[0][0] = p[0][0];
            end else begin
              q[0][0] = avg3(p[1][0], p[0][0], p[0][1]);
            end
          end
          if (ok[0][1]) begin
            q[0][1] = ok[0][0] ? avg3(p[0][0], p[0][1], p[0][2]) : (3 * p[0][1] + p[0][2] + 2) >> 2;
            for (int y = 1; y < 7; y++) q[0][y+1] = avg3(p[0][y], p[0][y+1], p[0][y+2]);
            q[0][8] = (p[0][7] + 3 * p[0][8] + 2) >> 2;
          end
          p = q;
        end
        predict_nxn(n, mode, p, ok[1][0], ok[0][1], pred);
        for (int y = 0; y < n; y++) begin
          for (int x = 0; x < n; x++) begin
            cy[by0+y+1][bx0+x+1] = clip1(pred[y][x] + res[16*(by0+y)+bx0+x]);
          end
        end
      end
    end else begin
      // Intra 16x16, I_PCM and fill
      int h = 0;
      int v = 0;
      int st = 0;
      int sl = 0;
      int dc;
      for (int i = 0; i < 8; i++) begin
        h += (i + 1) * (cy[0][8+i+1] - cy[0][6-i+1]);
        v += (i + 1) * (cy[8+i+1][0] - cy[6-i+1][0]);
      end
      for (int i = 0; i < 16; i++) begin
        st += cy[0][i+1];
        sl += cy[i+1][0];
      end
      if (mb.avail_a && mb.avail_b) dc = (st + sl + 16) >> 5;
      else if (mb.avail_a) dc = (sl + 8) >> 4;
      else if (mb.avail_b) dc = (st + 8) >> 4;
      else dc = 128;
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          int pv;
          int r = res[16*y+x];
          if (mb.mbc == CLS_IPCM) pv = 0;
          else if (mb.mbc == CLS_CONCEAL) begin
            pv = 128;
            r  = 0;
          end else begin
            case (mb.i16_mode)
              0: pv = cy[0][x+1];
              1: pv = cy[y+1][0];
              2: pv = dc;
              default: begin
                int a = 16 * (cy[16][0] + cy[0][16]);
                int b = (5 * h + 32) >>> 6;
                int c = (5 * v + 32) >>> 6;
                pv = clip1((a + b * (x - 7) + c * (y - 7) + 16) >>> 5);
              end
            endcase
          end
          cy[y+1][x+1] = clip1(pv + r);
        end
      end
    end

    // Chroma (clause 8.3.4)
    for (int p = 0; p < 2; p++) begin
      int h = 0;
      int v = 0;
      for (int i = 0; i < 4; i++) begin
        h += (i + 1) * (cc[p][0][4+i+1] - cc[p][0][2-i+1]);
        v += (i + 1) * (cc[p][4+i+1][0] - cc[p][2-i+1][0]);
      end
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          int pv;
          int r = res[256+64*p+8*y+x];
          if (mb.mbc == CLS_IPCM) pv = 0;
          else if (mb.mbc == CLS_CONCEAL) begin
            pv = 128;
            r  = 0;
          end else begin
            case (mb.chroma_mode)
              0: begin
                int xo = 4 * (x / 4);
                int yo = 4 * (y / 4);
                int st = 0;
                int sl = 0;
                for (int i = 0; i < 4; i++) begin
                  st += cc[p][0][xo+i+1];
                  sl += cc[p][yo+i+1][0];
                end
                if ((xo == 0 && yo == 0) || (xo > 0 && yo > 0)) begin
                  if (mb.avail_a && mb.avail_b) pv = (st + sl + 4) >> 3;
                  else if (mb.avail_a) pv = (sl + 2) >> 2;
                  else if (mb.avail_b) pv = (st + 2) >> 2;
                  else pv = 128;
                end else if (xo > 0) begin
                  if (mb.avail_b) pv = (st + 2) >> 2;
                  else if (mb.avail_a) pv = (sl + 2) >> 2;
                  else pv = 128;
                end else begin
                  if (mb.avail_a) pv = (sl + 2) >> 2;
                  else if (mb.avail_b) pv = (st + 2) >> 2;
                  else pv = 128;
                end
              end
              1: pv = cc[p][y+1][0];
              2: pv = cc[p][0][x+1];
              default: begin
                int a = 16 * (cc[p][8][0] + cc[p][0][8]);
                int b = (34 * h + 32) >>> 6;
                int c = (34 * v + 32) >>> 6;
                pv = clip1((a + b * (x - 3) + c * (y - 3) + 16) >>> 5);
              end
            endcase
          end
          cc[p][y+1][x+1] = clip1(pv + r);
        end
      end
    end

    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) recon[16*y+x] = cy[y+1][x+1];
    end
    for (int p = 0; p < 2; p++) begin
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) recon[256+64*p+8*y+x] = cc[p][y+1][x+1];
      end
    end
  endfunction

endpackage
