// Writes CORDIC request vectors, or compares the library CORDIC's answers with the model
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "bg_model.h"

int main(int argc, char** argv) {
  if (argc < 6) {
    fprintf(stderr, "usage: gen|check IN_W ANGLE_W ITER DIR\n");
    return 2;
  }
  const bool check = std::string(argv[1]) == "check";
  const unsigned in_w = unsigned(atoi(argv[2])), angle_w = unsigned(atoi(argv[3])), iter = unsigned(atoi(argv[4]));
  const std::string dir = argv[5];
  BgCordic cordic(in_w, angle_w, iter);
  std::mt19937_64 rng(5 + in_w);
  FILE* fin = fopen((dir + "/in.txt").c_str(), check ? "r" : "w");
  FILE* fout = check ? fopen((dir + "/out.txt").c_str(), "r") : nullptr;
  if (!fin || (check && !fout)) {
    printf("FAIL model_cordic_rtl: missing vector or result file in %s\n", dir.c_str());
    return 1;
  }
  const int64_t lim = int64_t(1) << (in_w - 1);
  int bad = 0, n = 0;
  for (int t = 0; t < 3000; t++) {
    int rot;
    long long x, y, rx, ry;
    unsigned a, ra;
    int zero;
    if (!check) {
      rot = t & 1;
      x = (long long)(rng() % uint64_t(2 * lim)) - lim;
      y = (long long)(rng() % uint64_t(2 * lim)) - lim;
      if (t % 50 == 0) x = -lim;
      if (t % 77 == 0) x = y = 0;
      if (t % 91 == 0) y = 0;
      if (t % 13 == 0) {
        x >>= rng() % (in_w - 1);
        y >>= rng() % (in_w - 1);
      }
      a = unsigned(rng()) & ((1u << angle_w) - 1);
      fprintf(fin, "%d %lld %lld %u\n", rot, x, y, a);
      continue;
    }
    if (fscanf(fin, "%d %lld %lld %u", &rot, &x, &y, &a) != 4) break;
    if (fscanf(fout, "%lld %lld %u %d", &rx, &ry, &ra, &zero) != 4) break;
    n++;
    BgCordicResult r = rot ? cordic.rotate(x, y, a) : cordic.vector(x, y);
    if (r.x != rx || r.y != ry || r.angle != ra || r.zero != bool(zero)) {
      if (bad < 5)
        fprintf(stderr, "  %s (%lld, %lld, %u): design %lld %lld %u %d, model %lld %lld %u %d\n",
                rot ? "rotate" : "vector", x, y, a, rx, ry, ra, zero, (long long)r.x, (long long)r.y, r.angle,
                int(r.zero));
      bad++;
    }
  }
  if (!check) return 0;
  if (n != 3000 || bad) {
    printf("FAIL model_cordic_rtl: %d of %d results differ (IN_W %u)\n", bad, n, in_w);
    return 1;
  }
  printf("checked %d results, IN_W %u ANGLE_W %u ITER %u\n", n, in_w, angle_w, iter);
  return 0;
}
