// Split compare of two times

// Sign of a - b - borrow over SIGN_WIDTH bits. The low SIGN_LOW_PARTS parts
// of SIGN_PART_WIDTH bits are compared alone and their results chained into
// the carry out of the low bits, and that carry picks one of two differences
// of the top bits. Synthesis builds a plain compare as one ripple chain,
// which is too slow for these compares. A module includes this file inside
// its body, after it has defined the three widths as local parameters.
function sign_negative;
  input [SIGN_WIDTH-1:0] a;
  input [SIGN_WIDTH-1:0] b;
  input                  borrow;
  reg   [SIGN_WIDTH-SIGN_LOW_PARTS*SIGN_PART_WIDTH-1:0] top_difference;
  reg   [SIGN_WIDTH-SIGN_LOW_PARTS*SIGN_PART_WIDTH-1:0] top_difference_borrowed;
  reg                    carry;
  integer                part;
  begin
    carry = !borrow;
    for (part = 0; part < SIGN_LOW_PARTS; part = part + 1) begin
      carry = (a[part*SIGN_PART_WIDTH+:SIGN_PART_WIDTH] > b[part*SIGN_PART_WIDTH+:SIGN_PART_WIDTH]) ||
              ((a[part*SIGN_PART_WIDTH+:SIGN_PART_WIDTH] == b[part*SIGN_PART_WIDTH+:SIGN_PART_WIDTH]) && carry);
    end
    top_difference = a[SIGN_WIDTH-1:SIGN_LOW_PARTS*SIGN_PART_WIDTH] - b[SIGN_WIDTH-1:SIGN_LOW_PARTS*SIGN_PART_WIDTH];
    top_difference_borrowed = a[SIGN_WIDTH-1:SIGN_LOW_PARTS*SIGN_PART_WIDTH] +
                              ~b[SIGN_WIDTH-1:SIGN_LOW_PARTS*SIGN_PART_WIDTH];
    sign_negative = carry ? top_difference[SIGN_WIDTH-SIGN_LOW_PARTS*SIGN_PART_WIDTH-1] :
                            top_difference_borrowed[SIGN_WIDTH-SIGN_LOW_PARTS*SIGN_PART_WIDTH-1];
  end
endfunction
