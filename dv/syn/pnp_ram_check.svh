// RAM checker stimulus and read check

function automatic logic [WIDTH-1:0] random_word();
  logic [WIDTH-1:0] word;
  for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
    word = WIDTH'({word, $urandom()});
  end
  return word;
endfunction

// Draw an address in a few words at the bottom of a random macro row span
function automatic logic [AW-1:0] random_addr();
  logic [AW-1:0] high;
  high = AW'($urandom());
  return (high & ~AW'(LOW_WORDS - 1)) | AW'($urandom_range(LOW_WORDS - 1, 0));
endfunction

// Count and show read mismatches
function automatic void check_read(input string wrapper);
  if (rdata !== model_rdata) begin
    o_errors++;
    if (o_errors <= 5) begin
      $display("%s %0dx%0d: read data %h, expected %h", wrapper, DEPTH, WIDTH, rdata, model_rdata);
    end
  end
endfunction
