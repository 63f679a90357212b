import numpy as np
from scipy import signal

SAMPLE_RATE = 16000.0
TICK_RATE = 1280000.0
RATIO = 80
COEF_SCALE = 2.0 ** 16
WORD_SCALE = 16.0
UNITY_GAIN = 4096.0
CIC_GAIN = 6400.0 / 8192.0
FULL_SCALE = 32768.0
COEF_LIMIT = 1 << 17


# crossover design

def design_crossover(kind, frequency, rate=SAMPLE_RATE):
    if kind == "linkwitz-riley":
        single = signal.butter(2, frequency, fs=rate, output="sos")
        sos = np.vstack([single, single])
    elif kind == "butterworth":
        sos = signal.butter(4, frequency, fs=rate, output="sos")
    else:
        raise ValueError("unknown crossover %r" % kind)

    # unit gain at DC in each section keeps the small numerator of the 4th order out of one section
    sos = sos.copy()
    for row in sos:
        row[:3] *= row[3:].sum() / row[:3].sum()
    return sos


def quantize(sos):
    sections = []
    for row in sos:
        values = [row[0], row[1], row[2], row[4], row[5]]
        words = [int(np.round(value * COEF_SCALE)) for value in values]
        if any(not -COEF_LIMIT <= word < COEF_LIMIT for word in words):
            raise ValueError("coefficient out of the Q2.16 range: %r" % values)
        sections.append(words)
    return sections


def section_polynomials(section):
    b0, b1, b2, a1, a2 = (value / COEF_SCALE for value in section)
    return np.array([b0, b1, b2]), np.array([1.0, a1, a2])


def response(sections, frequencies, rate=SAMPLE_RATE):
    total = np.ones(len(frequencies), dtype=complex)
    for section in sections:
        b, a = section_polynomials(section)
        _, h = signal.freqz(b, a, worN=frequencies, fs=rate)
        total *= h
    return total


def crossover_deviation(sections, sos, low, high, rate=SAMPLE_RATE, points=400):
    frequencies = np.geomspace(low, high, points)
    quantized = response(sections, frequencies, rate)
    _, designed = signal.sosfreqz(sos, worN=frequencies, fs=rate)
    deviation = 20 * np.log10(np.abs(quantized)) - 20 * np.log10(np.abs(designed))
    return float(np.max(np.abs(deviation)))


def response_db(sections, frequency, rate=SAMPLE_RATE):
    return float(20 * np.log10(np.abs(response(sections, np.array([float(frequency)]), rate)[0])))


# double-precision path

def cic_kernel():
    box = np.ones(RATIO)
    return np.convolve(np.convolve(box, box), box)


def float_path(x, sections, delay=0, gain=4096):
    y = np.asarray(x, dtype=float)
    for section in sections:
        b, a = section_polynomials(section)
        y = signal.lfilter(b, a, y)
    word = y / WORD_SCALE
    delayed = np.concatenate([np.zeros(delay), word])[:len(word)]
    return delayed * (gain / UNITY_GAIN)


# the modulator input lags the take by three ticks, two in the integrators and one in the register
def float_interpolate(s):
    stuffed = signal.upfirdn(cic_kernel(), np.asarray(s, dtype=float), up=RATIO) / 8192.0
    return np.concatenate([np.zeros(3), stuffed])[:len(s) * RATIO]


# tone level by a least-squares fit of sine, cosine and offset

def tone_level(values, frequency, rate):
    values = np.asarray(values, dtype=float)
    phase = 2 * np.pi * frequency * np.arange(len(values)) / rate
    basis = np.column_stack([np.sin(phase), np.cos(phase), np.ones(len(values))])
    solution, _, _, _ = np.linalg.lstsq(basis, values, rcond=None)
    return float(np.hypot(solution[0], solution[1]))


def level_db(values, frequency, rate, reference):
    return 20 * np.log10(tone_level(values, frequency, rate) / reference)


# receiver: two FIR stages from the bit rate to the sample rate

def receiver_filters():
    first = signal.firwin(97, 80000.0, window=("kaiser", 12.0), fs=TICK_RATE)
    second = signal.firwin(321, 7000.0, window=("kaiser", 12.0), fs=TICK_RATE / 8)
    return first, second


def receiver(bits):
    first, second = receiver_filters()
    levels = 2.0 * np.asarray(bits, dtype=float) - 1.0
    middle = signal.upfirdn(first, levels, down=8)
    return signal.upfirdn(second, middle, down=10) * FULL_SCALE


def receiver_delay():
    first, second = receiver_filters()
    return (len(first) - 1) / 2 / 8 / 10 + (len(second) - 1) / 2 / 10


def receiver_stopband():
    first, second = receiver_filters()
    _, h1 = signal.freqz(first, worN=np.array([152000.0, 320000.0, 640000.0]), fs=TICK_RATE)
    _, h2 = signal.freqz(second, worN=np.array([9000.0, 14000.0, 80000.0]), fs=TICK_RATE / 8)
    return float(20 * np.log10(np.max(np.abs(np.concatenate([h1, h2])))))


# integrator states rebuilt from x_m and the bits by running sums, from cleared integrators. Each bit must
# then be the sign of the second integrator one tick earlier.

def modulator_mismatches(xm, bits, feedback=32768):
    xm = np.asarray(xm, dtype=np.int64)
    feedback = np.where(np.asarray(bits) > 0, feedback, -feedback).astype(np.int64)
    first = np.cumsum(xm - feedback)
    second = np.cumsum(first - feedback)
    previous = np.concatenate([[0], second[:-1]])
    decided = np.where(previous >= 0, 1, 0)
    return int(np.count_nonzero(decided != np.asarray(bits))), int(np.max(np.abs(first))), \
        int(np.max(np.abs(second)))


# SINAD of one tone in a band. The Kaiser window keeps the leakage of a tone that is not on a bin far
# below the noise, at the price of a main lobe of about 13 bins on each side.

def sinad(values, frequency, rate=SAMPLE_RATE, band=(100.0, 2000.0), neighbours=14):
    values = np.asarray(values, dtype=float)
    count = len(values)
    window = signal.windows.kaiser(count, 38.0, sym=False)
    power = np.abs(np.fft.rfft((values - values.mean()) * window)) ** 2
    bins = np.fft.rfftfreq(count, 1.0 / rate)
    centre = int(np.argmin(np.abs(bins - frequency)))
    tone = np.zeros(len(bins), dtype=bool)
    tone[max(centre - neighbours, 0):centre + neighbours + 1] = True
    inside = (bins >= band[0]) & (bins <= band[1])
    noise = power[inside & ~tone].sum()
    return float(10 * np.log10(power[tone].sum() / noise))


# level detector and gain table in double precision, with an exact logarithm

def float_gain(words, table, attack_shift, release_shift):
    table = np.asarray(table, dtype=float)
    envelope = 0.0
    gains = np.empty(len(words))
    for index, word in enumerate(words):
        target = min(abs(float(word)), 32767.0) * 256.0
        if target > envelope:
            envelope += (target - envelope) / 2.0 ** attack_shift
        else:
            envelope -= (envelope - target) / 2.0 ** release_shift
        level = 64.0 * np.log2(envelope) if envelope >= 1.0 else 0.0
        position = min(max(level - 512.0, 0.0), 1023.0) / 32.0
        low = int(position)
        high = min(low + 1, 31)
        gains[index] = table[low] + (table[high] - table[low]) * (position - low)
    return gains


# fades

def fade_steps(delay, fade_shift, count):
    step = 1 << (12 - min(fade_shift, 12))
    index = np.arange(count)
    return np.where(index <= delay, 0, np.minimum((index - delay) * step, 4096))


def fade_out_steps(start, fade_shift, count):
    step = 1 << (12 - min(fade_shift, 12))
    return np.maximum(start - (np.arange(count) + 1) * step, 0)


# the tolerance covers the rounding of the bit-exact path against the double-precision one
def fade_check(output, reference, fade_shift, tolerance=0.0):
    output = np.asarray(output, dtype=float)
    reference = np.asarray(reference, dtype=float)
    step = 2.0 ** (12 - min(fade_shift, 12))
    largest = float(np.max(np.abs(np.diff(output)))) if len(output) > 1 else 0.0
    own = float(np.max(np.abs(np.diff(reference)))) if len(reference) > 1 else 0.0
    allowance = own + np.max(np.abs(reference)) * step / 4096.0 + 1.0 + 2 * tolerance
    return largest, float(allowance)
