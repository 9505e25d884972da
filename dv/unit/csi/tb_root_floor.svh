  function automatic longint root_floor(longint n);
    longint r;
    r = longint'($floor($sqrt(real'(n))));
    // Step to the exact floor because the real root is rounded for large n.
    while (r * r > n) r--;
    while ((r + 1) * (r + 1) <= n) r++;
    return r;
  endfunction

  // sigma, clamp flag, noise shift and noise-unit sigma of a scaled noise N
  function automatic void noise_expected(input longint n, output int sigma, output bit clamp,
                                         output int nshift, output int sn);
    if (n >= (64'd1 << 34)) begin
      sigma = 131071;
      clamp = 1;
      nshift = 0;
      sn = 131071;
    end else begin
      sigma = int'(root_floor(n));
      clamp = 0;
      nshift = 0;
      for (int k = 1; k <= 12; k++) if ((n << (2 * k)) < (64'd1 << 34)) nshift = k;
      sn = int'(root_floor(n << (2 * nshift)));
    end
  endfunction
