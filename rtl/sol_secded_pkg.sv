package sol_secded_pkg;

  localparam int unsigned MAX_DATA_W = 128;
  localparam int unsigned MAX_ECC_W = 9;
  localparam int unsigned MAX_SYNDROMES = 1 << MAX_ECC_W;

  typedef logic [MAX_ECC_W-1:0] column_t;
  typedef column_t [MAX_DATA_W-1:0] columns_t;

  // enough odd columns of weight three or more for the data bits, and one left for the mark
  function automatic bit widths_supported(int unsigned data_w, int unsigned ecc_w);
    return ecc_w >= 4 && ecc_w <= MAX_ECC_W && data_w >= 1 && data_w <= MAX_DATA_W &&
        data_w < (1 << (ecc_w - 1)) - ecc_w;
  endfunction

  // hsiao columns: whole weight classes in order, then the partial class
  // picked one by one to keep the row weights level
  function automatic columns_t hsiao_columns(int unsigned data_w, int unsigned ecc_w);
    columns_t                        columns;
    column_t                         candidates [MAX_SYNDROMES];
    logic        [MAX_SYNDROMES-1:0] taken;
    int unsigned                     row_weight [    MAX_ECC_W];
    int unsigned                     count;
    int unsigned                     weight;
    int unsigned                     class_size;
    int unsigned                     best;
    int unsigned                     best_max;
    int unsigned                     best_sum;
    int unsigned                     new_max;
    int unsigned                     new_sum;

    columns = '0;
    count   = 0;
    weight  = 3;
    for (int unsigned row = 0; row < MAX_ECC_W; row++) begin
      row_weight[row] = 0;
    end

    while (count < data_w && weight <= ecc_w) begin
      class_size = 0;
      taken = '0;
      for (int unsigned value = 0; value < (1 << ecc_w); value++) begin
        if ($countones(value) == weight) begin
          candidates[class_size] = column_t'(value);
          class_size++;
        end
      end

      if (count + class_size <= data_w) begin
        for (int unsigned pick = 0; pick < class_size; pick++) begin
          columns[count] = candidates[pick];
          for (int unsigned row = 0; row < ecc_w; row++) begin
            row_weight[row] += int'(candidates[pick][row]);
          end
          count++;
        end
      end else begin
        while (count < data_w) begin
          best = class_size;
          best_max = 0;
          best_sum = 0;
          for (int unsigned pick = 0; pick < class_size; pick++) begin
            if (!taken[pick]) begin
              new_max = 0;
              new_sum = 0;
              for (int unsigned row = 0; row < ecc_w; row++) begin
                if (row_weight[row] + int'(candidates[pick][row]) > new_max) begin
                  new_max = row_weight[row] + int'(candidates[pick][row]);
                end
                if (candidates[pick][row]) begin
                  new_sum += row_weight[row];
                end
              end
              if (best == class_size || new_max < best_max ||
                  (new_max == best_max && new_sum < best_sum)) begin
                best = pick;
                best_max = new_max;
                best_sum = new_sum;
              end
            end
          end
          taken[best] = 1'b1;
          columns[count] = candidates[best];
          for (int unsigned row = 0; row < ecc_w; row++) begin
            row_weight[row] += int'(candidates[best][row]);
          end
          count++;
        end
      end
      weight += 2;
    end
    return columns;
  endfunction

  // The mark is an odd syndrome that is neither a data column nor a check bit, the heaviest
  // and then the lowest. Every double-bit error has an even syndrome and every single-bit
  // error a column, so neither reaches the mark, and a marked word with one flipped bit has
  // an even syndrome other than zero and decodes as uncorrectable.
  function automatic column_t mark_syndrome(columns_t columns, int unsigned data_w,
                                            int unsigned ecc_w);
    logic        [MAX_SYNDROMES-1:0] used;
    column_t                         best;
    int unsigned                     best_weight;
    int unsigned                     weight;

    used = '0;
    for (int unsigned bit_index = 0; bit_index < data_w; bit_index++) begin
      used[columns[bit_index]] = 1'b1;
    end

    best = '0;
    best_weight = 0;
    for (int unsigned value = 1; value < (1 << ecc_w); value++) begin
      weight = $countones(value);
      if (weight % 2 == 1 && weight >= 3 && !used[value] && weight > best_weight) begin
        best = column_t'(value);
        best_weight = weight;
      end
    end
    return best;
  endfunction

endpackage
