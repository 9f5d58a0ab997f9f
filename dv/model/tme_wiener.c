#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "tme_model.h"

#define MAX_TAPS 31
#define MAX_WINDOW (2 * MAX_TAPS)
#define MAX_DIM (MAX_WINDOW + 8)
#define BF 9

/* The regressor of transmitted symbol q is the window u(SPS*q + o) for o from -(NTAPS-1) to DS,
   followed by one-hot vectors of symbols q-1 and q, so that levels can be applied at solve time. */
static struct {
    int p, ntaps, sps, coef_w, ns, ds, window, dim;
    int8_t *samples;
    int8_t *symbols;
    long long sample_count, symbol_count, capacity_samples, capacity_symbols;
    long long next;  /* first transmitted symbol not yet accumulated */
    double moment[MAX_DIM][MAX_DIM];
    double used;
} wn;

void tme_wiener_setup(int p, int ntaps, int sps, int coef_w)
{
    free(wn.samples);
    free(wn.symbols);
    memset(&wn, 0, sizeof wn);
    wn.p = p;
    wn.ntaps = ntaps;
    wn.sps = sps;
    wn.coef_w = coef_w;
    wn.ns = p * sps;
    wn.ds = sps * ((ntaps - 1) / sps);
    wn.window = ntaps + wn.ds;
    wn.dim = wn.window + 8;
}

void tme_wiener_reset(void)
{
    wn.sample_count = 0;
    wn.symbol_count = 0;
    wn.next = 0;
    wn.used = 0.0;
    memset(wn.moment, 0, sizeof wn.moment);
}

static void *grow(void *data, long long *capacity, long long needed)
{
    long long size = *capacity ? *capacity : 4096;
    void *grown;
    if (needed <= *capacity)
        return data;
    while (size < needed)
        size *= 2;
    grown = realloc(data, (size_t)size);
    if (!grown)
        abort();
    *capacity = size;
    return grown;
}

void tme_wiener_word(const int *samples, const int *symbols)
{
    wn.samples = grow(wn.samples, &wn.capacity_samples, wn.sample_count + wn.ns);
    wn.symbols = grow(wn.symbols, &wn.capacity_symbols, wn.symbol_count + wn.p);
    for (int i = 0; i < wn.ns; i++)
        wn.samples[wn.sample_count++] = (int8_t)samples[i];
    for (int k = 0; k < wn.p; k++) {
        int s = symbols ? symbols[k] : -1;
        wn.symbols[wn.symbol_count++] = (int8_t)(s < 0 || s > 3 ? -1 : s);
    }
}

static void accumulate(void)
{
    double v[MAX_DIM];

    while (wn.next < wn.symbol_count && (long long)wn.sps * wn.next + wn.ds < wn.sample_count) {
        long long q = wn.next++;
        int now, before;
        if (q < 1)
            continue;
        now = wn.symbols[q];
        before = wn.symbols[q - 1];
        if (now < 0 || before < 0)
            continue;
        for (int a = 0; a < wn.window; a++) {
            long long index = (long long)wn.sps * q + a - (wn.ntaps - 1);
            v[a] = index < 0 ? 0.0 : (double)wn.samples[index];
        }
        for (int a = 0; a < wn.window; a++) {
            if (v[a] == 0.0)
                continue;
            for (int b = a; b < wn.window; b++)
                wn.moment[a][b] += v[a] * v[b];
            wn.moment[a][wn.window + before] += v[a];
            wn.moment[a][wn.window + 4 + now] += v[a];
        }
        wn.moment[wn.window + before][wn.window + before] += 1.0;
        wn.moment[wn.window + before][wn.window + 4 + now] += 1.0;
        wn.moment[wn.window + 4 + now][wn.window + 4 + now] += 1.0;
        wn.used += 1.0;
    }
}

static double moment(int a, int b)
{
    return a <= b ? wn.moment[a][b] : wn.moment[b][a];
}

/* Cholesky solve with a light diagonal load, so that silent inputs give zero taps. */
static void solve(int size, double matrix[MAX_TAPS + 1][MAX_TAPS + 1], const double *rhs, double *result)
{
    double lower[MAX_TAPS + 1][MAX_TAPS + 1];
    double temp[MAX_TAPS + 1];
    double trace = 0.0;

    for (int i = 0; i < size; i++)
        trace += matrix[i][i];
    memset(lower, 0, sizeof lower);
    for (int i = 0; i < size; i++) {
        for (int j = 0; j <= i; j++) {
            double sum = matrix[i][j] + (i == j ? 1e-12 * trace / size + 1e-300 : 0.0);
            for (int k = 0; k < j; k++)
                sum -= lower[i][k] * lower[j][k];
            if (i == j)
                lower[i][i] = sum > 0.0 ? sqrt(sum) : 1e-150;
            else
                lower[i][j] = sum / lower[j][j];
        }
    }
    for (int i = 0; i < size; i++) {
        double sum = rhs[i];
        for (int k = 0; k < i; k++)
            sum -= lower[i][k] * temp[k];
        temp[i] = sum / lower[i][i];
    }
    for (int i = size - 1; i >= 0; i--) {
        double sum = temp[i];
        for (int k = i + 1; k < size; k++)
            sum -= lower[k][i] * result[k];
        result[i] = sum / lower[i][i];
    }
}

/* Normal equations of the taps around the cursor and the ideal-feedback tap. theta[NACT]
   multiplies the level of the previous transmitted symbol. Returns 0 when nothing was
   accumulated. */
static int normal_equations(double matrix[MAX_TAPS + 1][MAX_TAPS + 1], double *rhs, int *index, int *nact,
                            int *level, double *target_power)
{
    int cursor;
    int w = wn.window;
    double feedback_target = 0.0, feedback_power = 0.0;
    double n;

    tme_model_wiener_config(nact, &cursor, level);
    accumulate();
    if (wn.used < 1.0)
        return 0;
    n = wn.used;

    /* tap j multiplies u(SPS*q + cursor - j) */
    for (int j = 0; j < *nact; j++)
        index[j] = cursor - j + (wn.ntaps - 1);

    *target_power = 0.0;
    for (int i = 0; i < 4; i++) {
        feedback_power += (double)level[i] * level[i] * moment(w + i, w + i);
        *target_power += (double)level[i] * level[i] * moment(w + 4 + i, w + 4 + i);
        for (int k = 0; k < 4; k++)
            feedback_target += (double)level[i] * level[k] * moment(w + i, w + 4 + k);
    }
    *target_power /= n;
    for (int j = 0; j < *nact; j++) {
        double feedback = 0.0, target = 0.0;
        for (int k = 0; k < *nact; k++)
            matrix[j][k] = moment(index[j], index[k]) / n;
        for (int i = 0; i < 4; i++) {
            feedback += level[i] * moment(index[j], w + i);
            target += level[i] * moment(index[j], w + 4 + i);
        }
        matrix[j][*nact] = feedback / n;
        matrix[*nact][j] = feedback / n;
        rhs[j] = target / n;
    }
    matrix[*nact][*nact] = feedback_power / n;
    rhs[*nact] = feedback_target / n;
    return 1;
}

/* Mean-square error of theta against the normal equations. */
static double quadratic(int size, double matrix[MAX_TAPS + 1][MAX_TAPS + 1], const double *rhs,
                        const double *theta, double target_power)
{
    double mse = target_power;
    for (int i = 0; i < size; i++) {
        mse -= 2.0 * theta[i] * rhs[i];
        for (int k = 0; k < size; k++)
            mse += theta[i] * matrix[i][k] * theta[k];
    }
    return mse < 0.0 ? 0.0 : mse;
}

static int wiener_solve(double *theta, int *index, int *nact, int *level, double *mmse)
{
    double matrix[MAX_TAPS + 1][MAX_TAPS + 1];
    double rhs[MAX_TAPS + 1];
    double target_power;

    if (!normal_equations(matrix, rhs, index, nact, level, &target_power))
        return 0;
    solve(*nact + 1, matrix, rhs, theta);

    *mmse = target_power;
    for (int i = 0; i <= *nact; i++)
        *mmse -= theta[i] * rhs[i];
    if (*mmse < 0.0)
        *mmse = 0.0;
    return 1;
}

/* y = 4 * sum(c * u) in y units and x = y - b * L(previous) */
static double coef_scale(void)
{
    return (double)(1 << (wn.coef_w - 2)) / 4.0;
}

double tme_model_wiener(double *coef, double *tap)
{
    int nact, level[4];
    int index[MAX_TAPS];
    double theta[MAX_TAPS + 1];
    double mmse;

    for (int j = 0; j < wn.ntaps; j++)
        coef[j] = 0.0;
    *tap = 0.0;
    if (!wiener_solve(theta, index, &nact, level, &mmse))
        return 0.0;

    for (int j = 0; j < nact; j++)
        coef[j] = theta[j] * coef_scale();
    *tap = -theta[nact] * (double)(1 << BF);
    return mmse;
}

/* The same solution with every coefficient inside the signed COEF_W range. A coefficient
   beyond the range is held at its limit and the others are solved again, one at a time,
   the largest excess first. Returns the MSE of the limited solution. */
double tme_model_wiener_limited(double *coef, double *tap)
{
    int nact, level[4];
    int index[MAX_TAPS];
    int held[MAX_TAPS + 1];
    double matrix[MAX_TAPS + 1][MAX_TAPS + 1];
    double rhs[MAX_TAPS + 1];
    double theta[MAX_TAPS + 1];
    double target_power;
    double high = ((double)(1 << (wn.coef_w - 1)) - 1.0) / coef_scale();
    double low = -(double)(1 << (wn.coef_w - 1)) / coef_scale();

    for (int j = 0; j < wn.ntaps; j++)
        coef[j] = 0.0;
    *tap = 0.0;
    if (!normal_equations(matrix, rhs, index, &nact, level, &target_power))
        return 0.0;
    memset(held, 0, sizeof held);
    memset(theta, 0, sizeof theta);

    for (int round = 0; round <= nact; round++) {
        double reduced[MAX_TAPS + 1][MAX_TAPS + 1];
        double reduced_rhs[MAX_TAPS + 1];
        double result[MAX_TAPS + 1];
        int map[MAX_TAPS + 1];
        int size = 0, worst = -1;
        double excess = 0.0;

        for (int i = 0; i <= nact; i++)
            if (!held[i])
                map[size++] = i;
        for (int a = 0; a < size; a++) {
            reduced_rhs[a] = rhs[map[a]];
            for (int i = 0; i <= nact; i++)
                if (held[i])
                    reduced_rhs[a] -= matrix[map[a]][i] * theta[i];
            for (int b = 0; b < size; b++)
                reduced[a][b] = matrix[map[a]][map[b]];
        }
        solve(size, reduced, reduced_rhs, result);
        for (int a = 0; a < size; a++)
            theta[map[a]] = result[a];

        for (int j = 0; j < nact; j++) {
            double over = held[j] ? 0.0 : (theta[j] > high ? theta[j] - high : theta[j] < low ? low - theta[j] : 0.0);
            if (over > excess) {
                excess = over;
                worst = j;
            }
        }
        if (worst < 0)
            break;
        held[worst] = 1;
        theta[worst] = theta[worst] > high ? high : low;
    }

    for (int j = 0; j < nact; j++)
        coef[j] = theta[j] * coef_scale();
    *tap = -theta[nact] * (double)(1 << BF);
    return quadratic(nact + 1, matrix, rhs, theta, target_power);
}

/* Ideal-feedback MSE of integer coefficients and DFE tap, at the record's own moments. */
double tme_model_wiener_mse(const int *coef, int tap)
{
    int nact, level[4];
    int index[MAX_TAPS];
    double matrix[MAX_TAPS + 1][MAX_TAPS + 1];
    double rhs[MAX_TAPS + 1];
    double theta[MAX_TAPS + 1];
    double target_power;

    if (!normal_equations(matrix, rhs, index, &nact, level, &target_power))
        return 0.0;
    for (int j = 0; j < nact; j++)
        theta[j] = coef[j] / coef_scale();
    theta[nact] = -(double)tap / (double)(1 << BF);
    return quadratic(nact + 1, matrix, rhs, theta, target_power);
}

/* BIT ERROR RATIO */
struct labelled {
    double value;
    int upper;
};

static int by_value(const void *a, const void *b)
{
    double x = ((const struct labelled *)a)->value, y = ((const struct labelled *)b)->value;
    return (x > y) - (x < y);
}

/* Threshold between levels lower and upper with the fewest errors among the symbols
   sent at those two levels. Ties take the middle of the first run of best edges. */
static double best_threshold(const double *z, const int8_t *sent, long long count, int lower, int upper)
{
    struct labelled *pair = malloc(sizeof *pair * (size_t)(count ? count : 1));
    long long n = 0, errors = 0, best = -1, first = -1, last = -1;
    int running = 0;
    double threshold;

    if (!pair)
        abort();
    for (long long k = 0; k < count; k++) {
        if (sent[k] == lower || sent[k] == upper) {
            pair[n].value = z[k];
            pair[n].upper = sent[k] == upper;
            errors += !pair[n].upper;
            n++;
        }
    }
    if (n < 2) {
        free(pair);
        return 0.0;
    }
    qsort(pair, (size_t)n, sizeof *pair, by_value);

    /* edge g lies between values g-1 and g, and everything from g up is decided upper */
    for (long long g = 1; g < n; g++) {
        errors += pair[g - 1].upper ? 1 : -1;
        if (pair[g - 1].value == pair[g].value)
            continue;
        if (best < 0 || errors < best) {
            best = errors;
            first = last = g;
            running = 1;
        } else if (errors == best && running) {
            last = g;
        } else if (errors != best) {
            running = 0;
        }
    }
    if (best < 0)
        threshold = pair[0].value;
    else
        threshold = 0.25 * (pair[first - 1].value + pair[first].value + pair[last - 1].value + pair[last].value);
    free(pair);
    return threshold;
}

/* Bit error ratio of the Wiener equalizer with the transmitted previous symbol fed back,
   sliced at the thresholds of fewest errors, over the transmitted symbols from skip on. A
   record that sends only symbols 0 and 3 is NRZ, with one threshold and one bit per symbol,
   and the PAM4 count is Gray demapped to two bits. */
double tme_model_wiener_ber(long long skip, double *thresholds, long long *bit_errors, long long *bits)
{
    static const int gray[4] = {0, 1, 3, 2};
    int nact, level[4];
    int index[MAX_TAPS];
    double theta[MAX_TAPS + 1];
    double mmse;
    double *z;
    int8_t *sent;
    long long count = 0;
    int pam4 = 0;

    *bit_errors = 0;
    *bits = 0;
    for (int i = 0; i < 3; i++)
        thresholds[i] = 0.0;
    if (!wiener_solve(theta, index, &nact, level, &mmse))
        return -1.0;

    z = calloc((size_t)(wn.next + 1), sizeof *z);
    sent = calloc((size_t)(wn.next + 1), 1);
    if (!z || !sent)
        abort();
    for (long long q = skip < 1 ? 1 : skip; q < wn.next; q++) {
        int now = wn.symbols[q], before = wn.symbols[q - 1];
        double value;
        if (now < 0 || before < 0)
            continue;
        value = theta[nact] * level[before];
        for (int j = 0; j < nact; j++) {
            long long sample = (long long)wn.sps * q + index[j] - (wn.ntaps - 1);
            if (sample >= 0)
                value += theta[j] * wn.samples[sample];
        }
        z[count] = value;
        sent[count] = (int8_t)now;
        pam4 |= now == 1 || now == 2;
        count++;
    }

    if (pam4) {
        for (int i = 0; i < 3; i++)
            thresholds[i] = best_threshold(z, sent, count, i, i + 1);
        for (long long k = 0; k < count; k++) {
            int decision = (z[k] >= thresholds[0]) + (z[k] >= thresholds[1]) + (z[k] >= thresholds[2]);
            int wrong = gray[decision] ^ gray[sent[k]];
            *bit_errors += (wrong & 1) + (wrong >> 1);
        }
        *bits = 2 * count;
    } else {
        double middle = best_threshold(z, sent, count, 0, 3);
        for (int i = 0; i < 3; i++)
            thresholds[i] = middle;
        for (long long k = 0; k < count; k++)
            *bit_errors += (z[k] >= middle) != (sent[k] == 3);
        *bits = count;
    }
    free(z);
    free(sent);
    return count ? (double)*bit_errors / (double)*bits : -1.0;
}
