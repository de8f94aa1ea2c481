#pragma once

#include <vector>

// complementary pair by concatenation, chips as +1 and -1
inline void golay_pair(int log2_length, std::vector<int> &a, std::vector<int> &b) {
  a = {1};
  b = {1};
  for (int step = 0; step < log2_length; step++) {
    std::vector<int> next_a = a;
    std::vector<int> next_b = a;
    for (int chip : b) {
      next_a.push_back(chip);
      next_b.push_back(-chip);
    }
    a = next_a;
    b = next_b;
  }
}
