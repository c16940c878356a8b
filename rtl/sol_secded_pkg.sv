package sol_secded_pkg;

  localparam int unsigned MAX_DATA_W = 128;
  localparam int unsigned MAX_ECC_W = 9;
  localparam int unsigned MAX_SYNDROMES = 1 << MAX_ECC_W;

  typedef logic [MAX_ECC_W-1:0] column_t;
  typedef column_t [MAX_DATA_W-1:0] columns_t;

  // enough odd columns of weight three or more for the data bits
  function automatic bit widths_supported(int unsigned data_w, int unsigned ecc_w);
    return ecc_w >= 4 && ecc_w <= MAX_ECC_W && data_w >= 1 && data_w <= MAX_DATA_W &&
        data_w <= (1 << (ecc_w - 1)) - ecc_w;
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

  // double-bit errors, check bits included, whose syndrome is the given one
  function automatic int unsigned double_aliases(columns_t columns, int unsigned data_w,
                                                 int unsigned ecc_w, column_t syndrome);
    logic        [MAX_SYNDROMES-1:0] member;
    int unsigned                     hits;

    member = '0;
    for (int unsigned bit_index = 0; bit_index < data_w; bit_index++) begin
      member[columns[bit_index]] = 1'b1;
    end
    for (int unsigned row = 0; row < ecc_w; row++) begin
      member[1<<row] = 1'b1;
    end

    hits = 0;
    for (int unsigned bit_index = 0; bit_index < data_w; bit_index++) begin
      hits += int'(member[columns[bit_index]^syndrome]);
    end
    for (int unsigned row = 0; row < ecc_w; row++) begin
      hits += int'(member[column_t'(1<<row)^syndrome]);
    end
    return hits / 2;
  endfunction

  // The mark is an even syndrome, so a single-bit error never looks like it. An even
  // syndrome that no double-bit error reaches exists only for at most 2**(ecc_w-2) - ecc_w
  // data bits, which rules it out at 64+8, 50+7 and 68+8. The mark is therefore the even
  // syndrome reached by the fewest double-bit errors, preferring the heaviest and then the
  // lowest. This gives 8'hff for 64+8 (8 of 2,556 double-bit errors), 7'h3f for 50+7 (25 of
  // 1,596) and 8'hff for 68+8 (12 of 2,850). Those double-bit errors are reported as marked,
  // which still keeps the word from being used. In the same few cases a marked word that
  // also takes a single-bit error decodes as a corrected error and loses its mark.
  function automatic column_t mark_syndrome(columns_t columns, int unsigned data_w,
                                            int unsigned ecc_w);
    column_t     best;
    int unsigned best_hits;
    int unsigned best_weight;
    int unsigned hits;
    int unsigned weight;

    best = '0;
    best_hits = 0;
    best_weight = 0;
    for (int unsigned value = 1; value < (1 << ecc_w); value++) begin
      weight = $countones(value);
      if (weight % 2 == 0) begin
        hits = double_aliases(columns, data_w, ecc_w, column_t'(value));
        if (best == '0 || hits < best_hits || (hits == best_hits && weight > best_weight)) begin
          best = column_t'(value);
          best_hits = hits;
          best_weight = weight;
        end
      end
    end
    return best;
  endfunction

endpackage
